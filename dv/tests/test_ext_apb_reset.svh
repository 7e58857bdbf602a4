// =============================================================================
// test_ext_apb_reset.svh : APB transfers across a core reset
// =============================================================================

localparam int        APB_CORE_RESET_CYCLES = 40;
localparam longint    APB_SWEEP_LIMIT       = 4000;
localparam int        APB_CORE_PERIOD_PS    = 1876;
localparam bit [11:0] APB_WRITE_REG         = cou_ref_model::REG_QOS_WEIGHT + 12'h4;
localparam bit [31:0] APB_WRITE_RESET       = 32'd1;
localparam bit [31:0] APB_WRITE_VALUE       = 32'd5;
localparam bit [31:0] APB_ID_VALUE          = 32'h434F_0100;
localparam int        APB_RESET_ACK_PCLKS   = 4;

// One transfer and the core reset that meets it
class apb_reset_case;
  int        delay;
  longint    setup_cycle;
  longint    fall_cycle = -1;
  longint    rise_cycle = -1;
  longint    done_cycle = -1;
  realtime   start_time;
  realtime   fall_time;
  realtime   rise_time;
  realtime   done_time;
  bit        fell;
  bit        rose;
  bit        done;
  realtime   period;
  bit [31:0] rdata;
  bit        slverr;

  // The reset began while the transfer waited, before the APB clock edge
  // ahead of the completing one. PREADY is presented after that edge, so a
  // reset that begins later finds the response already on the bus.
  function bit across();
    return fell && fall_time < done_time - period;
  endfunction

  function bit inside_reset();
    return across() && (!rose || done_time <= rise_time);
  endfunction

  // The completion came after i_rst_n fell and before the reset ended as the
  // core clock sees it: the transfer completed inside the reset
  function bit done_in_reset();
    return fell && done_time > start_time && (!rose || done_time <= rise_time);
  endfunction

  // Time from the fall of i_rst_n, the start of the first core cycle of the
  // reset, to the APB clock edge of the completion, in i_pclk periods
  function real pclks_into_reset();
    return (done_time - start_time) / period;
  endfunction

  function string text();
    string where;
    string resp = "OKAY";
    if (slverr) resp = "PSLVERR";
    if (!fell || start_time >= done_time) where = "before the reset";
    else if (!across()) where = $sformatf("in the APB cycle in which the reset began, %.2f i_pclk cycles into it",
                                          pclks_into_reset());
    else if (inside_reset()) where = $sformatf("%0d core cycles (%.2f i_pclk cycles) into the reset",
                                               done_cycle - fall_cycle, pclks_into_reset());
    else where = $sformatf("%0d core cycles after the reset ended", done_cycle - rise_cycle);
    return $sformatf("reset from %0d cycles after PSEL rose (%0d cycles long), completion %s with %s and PRDATA 0x%08h",
                     fall_cycle - setup_cycle, rise_cycle - fall_cycle, where, resp, rdata);
  endfunction
endclass

// Start a transfer, and hold the core reset from delay core cycles after the
// cycle in which PSEL rises. Returns once the transfer has completed and the
// reset has ended.
task automatic apb_reset_meet(cou_env env, bit write, bit [11:0] addr, bit [31:0] wdata, int delay,
                              apb_reset_case c);
  longint  start = env.cycle;
  realtime edge_time;
  c.delay  = delay;
  c.period = real'(env.sys.pclk_ps) * 1ps;
  fork
    begin
      bit [31:0] rdata;
      bit        slverr;
      env.apb.transfer(write, addr, wdata, rdata, slverr);
      c.rdata      = rdata;
      c.slverr     = slverr;
      c.done_time  = $realtime;
      c.done_cycle = env.cycle;
      c.done       = 1;
    end
  join_none
  while (env.apb.vif.psel !== 1'b1 && env.cycle - start < APB_SWEEP_LIMIT) @(posedge env.sys.clk);
  c.setup_cycle = env.cycle;
  env.wait_cycles(delay);
  fork
    env.core_reset(APB_CORE_RESET_CYCLES);
  join_none

  // Reset edges as the core clock sees them. i_rst_n is driven at a core
  // clock edge, so the edge before the one that first sees it low is the
  // time it fell, the start of the first core cycle of the reset.
  edge_time = $realtime;
  while (!(c.done && c.rose) && env.cycle - start < APB_SWEEP_LIMIT) begin
    @(posedge env.sys.clk);
    if (!c.fell && env.sys.rst_n === 1'b0) begin
      c.fell       = 1;
      c.start_time = edge_time;
      c.fall_time  = $realtime;
      c.fall_cycle = env.cycle;
    end
    if (c.fell && !c.rose && env.sys.rst_n === 1'b1) begin
      c.rose       = 1;
      c.rise_time  = $realtime;
      c.rise_cycle = env.cycle;
    end
    edge_time = $realtime;
  end
  if (!c.done || !c.rose) begin
    env.error($sformatf("APB %0s 0x%03h with a core reset %0d cycles after PSEL rose: transfer done %0b, reset ended %0b after %0d cycles",
                        write ? "write" : "read", addr, delay, c.done, c.rose, APB_SWEEP_LIMIT));
  end
endtask

// Core cycles from PSEL to the end of a normal transfer at this APB clock,
// with margin, so the sweep reaches past its completion
function automatic int apb_sweep_last(cou_env env);
  return int'(5 * env.sys.pclk_ps / APB_CORE_PERIOD_PS) + 8;
endfunction

// =============================================================================
// apb_core_reset_read, apb_core_reset_write
// =============================================================================
// A read of ID, or a write of QOS_WEIGHT1, with a core reset of 40 cycles
// that begins 0 to about five APB periods after the cycle in which PSEL rises
// for the setup phase, one delay per transfer. A transfer that the reset
// meets must complete after the reset has ended, with PSLVERR and no effect
// (PRDATA 0), or with OKAY, and for a read the ID value, for a write its
// effect undone or kept (interface specification, Core reset alone). PREADY
// seen high during the reset completes the transfer in the APB model, so it
// shows as a completion inside the reset. Such a completion is allowed only
// for a transfer the core had carried out before the reset began: with OKAY,
// the response of the access (for a read the ID value, for a write its effect
// undone by the reset), and within four i_pclk periods of the fall of
// i_rst_n. +PCLK_PS sets the APB clock.
task automatic apb_core_reset_sweep(cou_env env, bit write);
  string label = "APB_CORE_RESET_READ";
  int    last;
  int    across = 0;
  int    in_reset = 0;
  int    wrong = 0;
  int    errors_out = 0;
  int    undone = 0;
  int    kept = 0;
  int    done_in = 0;
  real   most_in = 0.0;
  if (write) label = "APB_CORE_RESET_WRITE";
  test_begin(env, 400000);
  wait_ready(env);
  last = apb_sweep_last(env);
  env.info($sformatf("%s: APB clock period %0d ps, reset delays 0 to %0d core cycles", label, env.sys.pclk_ps,
                     last));

  for (int delay = 0; delay <= last; delay++) begin
    apb_reset_case c = new();
    string         bad = "";
    apb_reset_meet(env, write, write ? APB_WRITE_REG : cou_ref_model::REG_ID, APB_WRITE_VALUE, delay, c);
    if (!c.done || !c.rose) break;
    if (c.across()) across++;
    if (c.slverr && c.across()) errors_out++;

    // Completion and response. Inside the reset only a transfer carried out
    // before it may complete, with OKAY and within four i_pclk periods.
    if (c.inside_reset()) in_reset++;
    if (c.done_in_reset()) begin
      done_in++;
      if (c.pclks_into_reset() > most_in) most_in = c.pclks_into_reset();
    end
    if (c.done_in_reset() && c.slverr) begin
      bad = "expected OKAY for a completion inside the reset, or completion after the reset ended";
    end else if (c.done_in_reset() && c.done_time - c.start_time > APB_RESET_ACK_PCLKS * c.period) begin
      bad = $sformatf("expected completion within %0d i_pclk cycles of the start of the reset or after it ended",
                      APB_RESET_ACK_PCLKS);
    end else if (!c.across() && c.slverr) begin
      bad = "expected OKAY for a transfer that completed before the reset";
    end else if (!write && !c.slverr && c.rdata !== APB_ID_VALUE) begin
      bad = $sformatf("expected PRDATA 0x%08h with OKAY", APB_ID_VALUE);
    end else if (!write && c.slverr && c.rdata !== '0) begin
      bad = "expected PRDATA 0 with PSLVERR";
    end
    if (bad != "") begin
      wrong++;
      env.error($sformatf("%s delay %0d: %s, seen %s", label, delay, bad, c.text()));
    end else begin
      env.info($sformatf("%s delay %0d: %s", label, delay, c.text()));
    end
    wait_ready(env);

    // A write's effect after the reset
    if (write) begin
      bit [31:0] value;
      reg_read(env, APB_WRITE_REG, value);
      if (value == APB_WRITE_RESET && c.across()) undone++;
      if (value == APB_WRITE_VALUE && c.across()) kept++;
      if (c.across() && c.slverr && value !== APB_WRITE_RESET) begin
        wrong++;
        env.error($sformatf("%s delay %0d: write ended with PSLVERR, expected no effect (0x%08h), read 0x%08h",
                            label, delay, APB_WRITE_RESET, value));
      end else if (c.done_in_reset() && value !== APB_WRITE_RESET) begin
        wrong++;
        env.error($sformatf("%s delay %0d: write completed inside the reset, carried out before it, expected its effect undone (0x%08h), read 0x%08h",
                            label, delay, APB_WRITE_RESET, value));
      end else if (c.across() && value !== APB_WRITE_RESET && value !== APB_WRITE_VALUE) begin
        wrong++;
        env.error($sformatf("%s delay %0d: expected 0x%08h or 0x%08h after the reset, read 0x%08h", label,
                            delay, APB_WRITE_RESET, APB_WRITE_VALUE, value));
      end
      reg_write(env, APB_WRITE_REG, APB_WRITE_RESET);
    end
  end

  $display("%s: APB clock %0d ps, %0d reset delays, %0d resets met a transfer in flight, %0d of them completed inside the reset, %0d with PSLVERR, %0d wrong outcomes%s",
           label, env.sys.pclk_ps, last + 1, across, in_reset, errors_out, wrong,
           write ? $sformatf(", write undone %0d and kept %0d", undone, kept) : "");
  $display("%s: APB clock %0d ps, %0d completions inside the reset, largest %.2f i_pclk cycles after i_rst_n fell (limit %0d)",
           label, env.sys.pclk_ps, done_in, most_in, APB_RESET_ACK_PCLKS);
  expect_at_least(env, $sformatf("%s: resets that met a transfer in flight", label), 1, across);
  test_finish(env);
endtask

task automatic test_apb_core_reset_read(cou_env env);
  apb_core_reset_sweep(env, 0);
endtask

task automatic test_apb_core_reset_write(cou_env env);
  apb_core_reset_sweep(env, 1);
endtask
