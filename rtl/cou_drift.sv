// =============================================================================
// cou_drift.sv : read and write eye drift tracker
// =============================================================================

module cou_drift
  import cou_pkg::*;
  import cou_maint_pkg::*;
#(
    // Bits probed per pseudo-channel and the commit lead, reduced only in
    // the formal harness. The commit lands COMMIT_LEAD cycles after it is
    // chosen, which must exceed the largest read latency RD_LAT allows, so
    // that every burst that could reach its data cycle is issued under the
    // hold.
    parameter int NUM_BITS    = DQ_BITS,
    parameter int COMMIT_LEAD = 64
) (

    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic                            i_enable,
    input logic       [DRIFT_PERIOD_W-1:0] i_period,
    input logic       [DRIFT_BUDGET_W-1:0] i_budget,
    input short_tck_t                      i_rl,
    input short_tck_t                      i_wl,
    input short_tck_t                      i_rtw,
    input short_tck_t                      i_wtr,

    // Back-end state per pseudo-channel
    input logic [NUM_PC-1:0] i_shadow,
    input logic [NUM_PC-1:0] i_last_write,

    // Maintenance operations and results per pseudo-channel
    output logic      [NUM_PC-1:0] o_op_valid,
    output maint_op_t [NUM_PC-1:0] o_op,
    input  logic      [NUM_PC-1:0] i_port_idle,
    input  logic      [NUM_PC-1:0] i_streaming,
    input  logic      [NUM_PC-1:0] i_req_grant,
    input  logic      [NUM_PC-1:0] i_port_quiet,
    input  logic      [NUM_PC-1:0] i_ret_valid,
    input  result_t   [NUM_PC-1:0] i_ret_result,
    input  dq_mask_t  [NUM_PC-1:0] i_ret_pass,

    // PHY control, registered by the owner mux
    output phyctl_t o_phyctl,

    // Column commands held for the data cycle of a commit, next cycle
    output logic [NUM_PC-1:0][NUM_PHASES-1:0] o_hold_rd_next,
    output logic [NUM_PC-1:0][NUM_PHASES-1:0] o_hold_wr_next,

    // Trained windows and main taps
    output logic o_look_pc,
    output logic o_look_dir,
    output dq_t  o_look_index,
    input  tap_t i_look_tap,
    input  tap_t i_look_low,
    input  tap_t i_look_high,
    output logic o_tap_we,
    output logic o_tap_pc,
    output logic o_tap_dir,
    output dq_t  o_tap_index,
    output tap_t o_tap_value,
    output tap_t o_tap_low,
    output tap_t o_tap_high,

    // Status
    output logic o_busy,
    output logic o_finishing,
    output logic o_update_inc
);

  localparam tap_t TAP_TOP = tap_t'(NUM_TAPS - 1);

  localparam int LEAD_W = $clog2(COMMIT_LEAD + 1);
  localparam int TURN_W = 10;

  typedef logic [DRIFT_PERIOD_W-1:0] period_t;
  typedef logic [DRIFT_BUDGET_W-1:0] budget_t;
  typedef logic [LEAD_W-1:0] lead_t;
  typedef logic [TURN_W-1:0] turn_t;

  // ===========================================================================
  // Round charge
  // ===========================================================================
  // Twelve bursts, the data-bus gaps of one read-to-write and one
  // write-to-read turn at the programmed timings, and the commit cycle. The
  // column path issues the first command after a turn one cycle after its
  // interval allows, so each turn is charged one cycle more.
  localparam int TURN_LATE_CYCLES = 2;

  turn_t   rtw_sum;
  turn_t   rtw_less;
  turn_t   rtw_gap;
  turn_t   turn_tck;
  turn_t   turn_cycles;
  budget_t charge_r;

  assign rtw_sum     = turn_t'(i_rtw) + turn_t'(i_wl);
  assign rtw_less    = turn_t'(i_rl) + turn_t'(2);
  assign rtw_gap     = (rtw_sum > rtw_less) ? rtw_sum - rtw_less : '0;
  assign turn_tck    = rtw_gap + turn_t'(i_wtr) + turn_t'(i_rl);
  assign turn_cycles = (turn_tck + turn_t'(1)) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= '0;
    end else begin
      charge_r <= budget_t'(DRIFT_ACCESSES + 1 + TURN_LATE_CYCLES) + budget_t'(turn_cycles);
    end
  end

  // ===========================================================================
  // Round schedule
  // ===========================================================================
  // The two pseudo-channels are due half a period apart and run their rounds
  // independently, so a slow access on one never delays the other.
  period_t              phase_r;
  period_t              phase_nxt;
  logic    [NUM_PC-1:0] due_r;
  logic    [NUM_PC-1:0] due;
  logic    [NUM_PC-1:0] pending_r;
  budget_t [NUM_PC-1:0] credit_r;
  budget_t [NUM_PC-1:0] credit_less_r;
  logic    [NUM_PC-1:0] charged_r;
  budget_t [NUM_PC-1:0] credit_now;
  logic    [NUM_PC-1:0] affordable;
  logic    [NUM_PC-1:0] round_idle;
  logic    [NUM_PC-1:0] round_finishing;
  logic    [NUM_PC-1:0] round_start;
  logic    [NUM_PC-1:0] charge;

  // The due compares are made on the next phase and registered, so the
  // period compare stays out of the round and slot logic. PC0 is due at phase
  // 0, which is also the reset phase. The phase rests at 0 while the tracker
  // is off, where DRIFT_PERIOD 0 would also make PC1 due, so PC1 is never
  // made due in a cycle with the tracker off.
  always_comb begin
    if (!i_enable || (phase_r >= i_period - period_t'(1))) begin
      phase_nxt = '0;
    end else begin
      phase_nxt = phase_r + period_t'(1);
    end
  end

  assign due = due_r & {NUM_PC{i_enable}};

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      affordable[pc]  = i_shadow[pc] || (credit_now[pc] >= charge_r);
      round_start[pc] = pending_r[pc] && round_idle[pc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      due_r   <= NUM_PC'(1);
    end else begin
      phase_r  <= phase_nxt;
      due_r[0] <= (phase_nxt == '0);
      due_r[1] <= i_enable && (phase_nxt == (i_period >> 1));
    end
  end

  // A round's charge comes with its first take, which carries the port's
  // arbiter grant, so it is registered. The credit after the charge is made
  // every cycle and selected by the registered charge in the next.
  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      credit_now[pc] = charged_r[pc] ? credit_less_r[pc] : credit_r[pc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      pending_r     <= '0;
      credit_r      <= '0;
      credit_less_r <= '0;
      charged_r     <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (round_start[pc]) begin
          pending_r[pc] <= 1'b0;
        end
        if (due[pc]) begin
          pending_r[pc] <= 1'b1;
        end
        credit_r[pc]      <= due[pc] ? i_budget : credit_now[pc];
        credit_less_r[pc] <= credit_now[pc] - charge_r;
        charged_r[pc]     <= charge[pc] && !i_shadow[pc] && !due[pc];
      end
    end
  end

  // ===========================================================================
  // Rounds
  // ===========================================================================
  // A port takes the next streamed operation in the grant of the one it
  // holds, so the grant is ANDed in here rather than in the port.
  logic        [NUM_PC-1:0]      op_ready;
  logic        [NUM_PC-1:0]      slot_req;
  logic        [NUM_PC-1:0]      step_grant;
  logic                          look_dir_r;
  dq_t                           look_index_r;
  tap_t                          look_tap_r;
  tap_t                          look_low_r;
  tap_t                          look_high_r;
  logic        [NUM_PC-1:0]      look_dir;
  dq_t         [NUM_PC-1:0]      look_index;
  logic        [NUM_PC-1:0]      step_dir;
  dq_t         [NUM_PC-1:0]      step_index;
  logic        [NUM_PC-1:0]      ctl_valid;
  phyctl_sel_e [NUM_PC-1:0]      ctl_sel;
  tap_t        [NUM_PC-1:0]      ctl_value;
  logic        [NUM_PC-1:0][1:0] ctl_set;
  logic        [NUM_PC-1:0]      update;
  logic        [NUM_PC-1:0]      store_we;
  tap_t        [NUM_PC-1:0]      store_tap;
  tap_t        [NUM_PC-1:0]      store_low;
  tap_t        [NUM_PC-1:0]      store_high;
  logic        [NUM_PC-1:0]      commit_req;
  logic        [NUM_PC-1:0]      commit_done;

  assign op_ready = i_port_idle | (i_streaming & i_req_grant);

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_round
    cou_drift_round #(
        .NUM_BITS(NUM_BITS)
    ) u_round (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_enable),
        .i_start       (round_start[pc]),
        .o_idle        (round_idle[pc]),
        .o_finishing   (round_finishing[pc]),
        .i_affordable  (affordable[pc]),
        .o_charge      (charge[pc]),
        .i_last_write  (i_last_write[pc]),
        .o_op_valid    (o_op_valid[pc]),
        .o_op          (o_op[pc]),
        .i_op_ready    (op_ready[pc]),
        .i_port_quiet  (i_port_quiet[pc]),
        .i_ret_valid   (i_ret_valid[pc]),
        .i_ret_result  (i_ret_result[pc]),
        .i_ret_pass    (i_ret_pass[pc]),
        .o_slot_req    (slot_req[pc]),
        .i_step        (step_grant[pc]),
        .i_looked_dir  (look_dir_r),
        .i_looked_index(look_index_r),
        .o_look_dir    (look_dir[pc]),
        .o_look_index  (look_index[pc]),
        .i_look_tap    (look_tap_r),
        .i_look_low    (look_low_r),
        .i_look_high   (look_high_r),
        .o_step_dir    (step_dir[pc]),
        .o_step_index  (step_index[pc]),
        .o_ctl_valid   (ctl_valid[pc]),
        .o_ctl_sel     (ctl_sel[pc]),
        .o_ctl_value   (ctl_value[pc]),
        .o_ctl_set     (ctl_set[pc]),
        .o_update      (update[pc]),
        .o_store_we    (store_we[pc]),
        .o_store_tap   (store_tap[pc]),
        .o_store_low   (store_low[pc]),
        .o_store_high  (store_high[pc]),
        .o_commit_req  (commit_req[pc]),
        .i_commit_done (commit_done[pc])
    );
  end

  // ===========================================================================
  // Commit
  // ===========================================================================
  // One commit at a time. Its data cycle is COMMIT_LEAD cycles after the
  // choice, counted at the PHY port, which is a cycle behind the grants of
  // the command arbiter and the control updates made here. A column command
  // granted with wait_r = D is on the port a cycle later, so its data window
  // starts at tCK 2 (D - 1) + 2 + phase + latency from the commit cycle's
  // start and must not fall on [-1, 1], which is latency + phase in
  // [2D - 3, 2D - 1].
  logic       commit_busy_r;
  logic       commit_pc_r;
  lead_t      wait_r;
  logic       commit_turn_r;
  logic       commit_start;
  logic       commit_pick;
  logic       commit_pc_nxt;
  logic       commit_now;
  logic       commit_busy_nxt;
  lead_t      wait_nxt;
  short_tck_t rl_r;
  short_tck_t wl_r;

  assign commit_start = !commit_busy_r && (commit_req != '0);
  assign commit_pick = (commit_req == 2'b11) ? commit_turn_r : commit_req[1];
  assign commit_pc_nxt = commit_start ? commit_pick : commit_pc_r;
  assign commit_now = commit_busy_r && (wait_r == lead_t'(1));

  always_comb begin
    commit_busy_nxt = commit_busy_r;
    wait_nxt        = wait_r;
    if (commit_start) begin
      commit_busy_nxt = 1'b1;
      wait_nxt        = lead_t'(COMMIT_LEAD);
    end else if (commit_now) begin
      commit_busy_nxt = 1'b0;
      wait_nxt        = '0;
    end else if (commit_busy_r) begin
      wait_nxt = wait_r - lead_t'(1);
    end
  end

  function automatic logic on_commit(short_tck_t latency, logic phase, lead_t wait_cycles);
    logic [TURN_W-1:0] at;
    logic [TURN_W-1:0] twice;
    at    = TURN_W'(latency) + TURN_W'(phase);
    twice = TURN_W'(wait_cycles) << 1;
    return (at + TURN_W'(3) >= twice) && (at + TURN_W'(1) <= twice);
  endfunction

  // Phases whose column command would reach the commit's data cycle. The
  // hold leaves for the command arbiter a cycle ahead and is registered
  // there, so the latencies are registered here to keep every hold output
  // on registers. Like the load table of the timing tracker they follow
  // the timing registers without a reset, and a write to RL or WL reaches
  // the hold one cycle later.
  logic [NUM_PHASES-1:0] rd_hit;
  logic [NUM_PHASES-1:0] wr_hit;

  always_ff @(posedge i_clk) begin
    rl_r <= i_rl;
    wl_r <= i_wl;
  end

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      rd_hit[p] = on_commit(rl_r, 1'(p), wait_nxt);
      wr_hit[p] = on_commit(wl_r, 1'(p), wait_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_busy_r <= 1'b0;
      commit_pc_r   <= 1'b0;
      wait_r        <= '0;
      commit_turn_r <= 1'b0;
    end else begin
      commit_busy_r <= commit_busy_nxt;
      wait_r        <= wait_nxt;
      if (commit_start) begin
        commit_pc_r <= commit_pick;
        if (commit_req == 2'b11) begin
          commit_turn_r <= !commit_turn_r;
        end
      end
    end
  end

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      o_hold_rd_next[pc] = (commit_busy_nxt && (commit_pc_nxt == 1'(pc))) ? rd_hit : '0;
      o_hold_wr_next[pc] = (commit_busy_nxt && (commit_pc_nxt == 1'(pc))) ? wr_hit : '0;
    end
  end

  always_comb begin
    commit_done = '0;
    commit_done[commit_pc_r] = commit_now;
  end

  // ===========================================================================
  // Lookup slot
  // ===========================================================================
  // A granted round looks up one bit, and steps and writes it in the next
  // cycle from the registered lookup. The grant uses only registered state,
  // and none is given in the cycle before a commit, whose update takes the
  // port.
  logic [NUM_PC-1:0] look_grant;
  logic              look_pc;
  logic              turn_r;
  logic [NUM_PC-1:0] step_r;
  logic              step_pc;
  logic              slot_blocked;

  assign slot_blocked = commit_busy_r && (wait_r == lead_t'(2));
  assign step_grant = step_r;
  assign step_pc = step_r[1];

  assign look_pc = (slot_req == 2'b11) ? turn_r : slot_req[1];
  assign look_grant[0] = slot_req[0] && !look_pc && !slot_blocked;
  assign look_grant[1] = slot_req[1] && look_pc && !slot_blocked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
      step_r <= '0;
    end else begin
      if (slot_req == 2'b11) begin
        turn_r <= !turn_r;
      end
      step_r <= look_grant;
    end
  end

  // Looked-up taps
  always_ff @(posedge i_clk) begin
    if (look_grant != '0) begin
      look_dir_r   <= o_look_dir;
      look_index_r <= o_look_index;
      look_tap_r   <= i_look_tap;
      look_low_r   <= i_look_low;
      look_high_r  <= i_look_high;
    end
  end

  assign o_look_pc    = look_pc;
  assign o_look_dir   = look_dir[look_pc];
  assign o_look_index = look_index[look_pc];

  // ===========================================================================
  // Step, store write and PHY control
  // ===========================================================================
  always_comb begin
    o_phyctl = '0;
    if (commit_now) begin
      o_phyctl.valid = 1'b1;
      o_phyctl.pc    = commit_pc_r;
      o_phyctl.sel   = PHYCTL_COMMIT;
    end else begin
      o_phyctl.valid = ctl_valid[step_pc] && step_grant[step_pc];
      o_phyctl.pc    = step_pc;
      o_phyctl.sel   = ctl_sel[step_pc];
      o_phyctl.index = PHYCTL_INDEX_W'(step_index[step_pc]);
      o_phyctl.value = {ctl_set[step_pc], ctl_value[step_pc]};
    end
  end

  assign o_tap_we     = store_we[step_pc] && step_grant[step_pc];
  assign o_tap_pc     = step_pc;
  assign o_tap_dir    = step_dir[step_pc];
  assign o_tap_index  = step_index[step_pc];
  assign o_tap_value  = store_tap[step_pc];
  assign o_tap_low    = store_low[step_pc];
  assign o_tap_high   = store_high[step_pc];
  assign o_update_inc = update[step_pc] && step_grant[step_pc];
  assign o_busy       = (round_idle != '1) || commit_busy_r;
  assign o_finishing  = (round_finishing != '0) || commit_busy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // A commit never shares the control port with a step
  a_commit_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_now |-> (step_r == '0));

  // The round that asked for the commit is still waiting for it
  a_commit_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_now |-> commit_req[commit_pc_r]);

  // No shadow write of a pseudo-channel while its commit is pending
  a_no_write_under_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_busy_r && o_phyctl.valid && (o_phyctl.sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN})
      |-> (o_phyctl.pc != commit_pc_r));

  // One tap at most against the tap looked up in the cycle before, and a
  // moved tap reaches its shadow in the cycle of its store write
  a_one_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we |-> (o_tap_value == look_tap_r)
              || ((o_tap_value == look_tap_r + tap_t'(1)) && (look_tap_r != TAP_TOP))
              || ((o_tap_value == look_tap_r - tap_t'(1)) && (look_tap_r != '0)));

  a_moved_tap_to_phy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we && (o_tap_value != look_tap_r) |-> o_update_inc && o_phyctl.valid
      && (o_phyctl.sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN})
      && (PHYCTL_VALUE_W'(o_tap_value) == o_phyctl.value));

  a_one_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(look_grant));

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(step_r));

  // A bit is never looked up in the cycle in which it is written
  a_no_stale_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we && (look_grant != '0) |->
      (o_look_pc != o_tap_pc) || (o_look_dir != o_tap_dir) || (o_look_index != o_tap_index));

  // A written bit is the one looked up in the cycle before
  a_step_after_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_we |-> (o_tap_pc == $past(
      o_look_pc
  )) && (o_tap_dir == look_dir_r) && (o_tap_index == look_index_r));

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_assert
    a_charge_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge[pc] |-> i_shadow[pc] || credit_now[pc] >= charge_r);
  end
`endif

endmodule
