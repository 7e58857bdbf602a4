// =============================================================================
// tb_refresh.sv : unit testbench of the refresh engine
// =============================================================================

module tb_refresh;
  import cou_pkg::*;
  import tb_refresh_model_pkg::*;

  localparam int HALF_PERIOD = 500;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_ERRORS = 10;
  localparam int ADMIT_LAG = 2;
  localparam int MAX_COL_PENDING = 48;
  localparam int MAX_ROW_PENDING = 2;
  localparam int NO_VBA = -1;

  // ===========================================================================
  // Clock, reset and configuration
  // ===========================================================================
  logic    clk;
  logic    rst_n;
  int      cycle;
  timing_t timing;
  int      errors;
  bit      trace;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // ===========================================================================
  // Engine under test
  // ===========================================================================
  // Tests set refresh_en, ref_cap and recovered; each cycle applies them
  logic                                 refresh_en;
  logic        [     REF_CAP_W-1:0] ref_cap;
  logic                                 refresh_en_q;
  logic                                 refresh_en_seen;
  logic        [     REF_CAP_W-1:0] ref_cap_q;
  logic                                 recovered_q;
  issued_cmd_t [    NUM_PHASES-1:0] issued;
  logic                                 recovered;
  logic                                 swept;
  logic        [      NUM_VBAS-1:0] row_pending;
  logic        [     NUM_BANKS-1:0] col_pending;
  logic        [     NUM_BANKS-1:0] bank_open;
  ref_cmd_t                             ref_cmd;
  logic                                 ref_grant;
  logic        [     NUM_BANKS-1:0] bank_need;
  logic        [     NUM_BANKS-1:0] bank_block;
  logic        [      NUM_VBAS-1:0] vba_block;
  logic        [      NUM_VBAS-1:0] vba_refreshing;
  logic                                 shadow;
  logic                                 postpone_inc;
  logic                                 forced_inc;

  cou_refresh u_refresh (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_refresh_en    (refresh_en_q),
    .i_ref_cap       (ref_cap_q),
    .i_timing        (timing),
    .i_issued        (issued),
    .i_recovered     (recovered_q),
    .o_swept         (swept),
    .i_row_pending   (row_pending),
    .i_col_pending   (col_pending),
    .i_bank_open     (bank_open),
    .o_ref_cmd       (ref_cmd),
    .i_ref_grant     (ref_grant),
    .o_bank_need     (bank_need),
    .o_bank_block    (bank_block),
    .o_vba_block     (vba_block),
    .o_vba_refreshing(vba_refreshing),
    .o_shadow        (shadow),
    .o_postpone_inc  (postpone_inc),
    .o_forced_inc    (forced_inc)
  );

  `include "tb_refresh_env.svh"

  // ===========================================================================
  // Checks of one cycle against the model
  // ===========================================================================
  function automatic bit vba_idle_inputs(int v);
    return !row_pending[v] && !col_pending[bank_a_of(v)] && !col_pending[bank_b_of(v)]
        && !bank_open[bank_a_of(v)] && !bank_open[bank_b_of(v)];
  endfunction

  logic [NUM_VBAS-1:0] block_last;
  bit                  idle_last;
  bit                  start_ok_last;
  bit                  forced_last;
  int                  head_last;
  bit                  exp_postpone_last;
  bit                  exp_forced_inc_last;

  function automatic void check_cycle(int phase);
    int head;
    head = model.head_vba();

    // Sweep: nothing before recovery
    if (!recovered_q && !model.swept && ref_cmd.valid) fail("REFPB offered before recovery");
    if (swept != model.swept) fail($sformatf("o_swept %0d, expected %0d", swept, model.swept));

    // Order and pairing
    if (ref_grant && int'(ref_cmd.bank) != model.next_bank()) begin
      fail($sformatf("REFPB to bank %0d, expected bank %0d", ref_cmd.bank, model.next_bank()));
    end

    // Forced flag of the offer
    if (ref_cmd.valid) begin
      bit want_forced;
      if (model.ref_count % 2 == 0) begin
        want_forced = !model.swept || model.head_forced;
      end else begin
        want_forced = 1;
      end
      if (want_forced && !ref_cmd.forced) fail("forced REFPB offered as not forced");
      if (ref_cmd.forced && !want_forced && !model.head_forced) begin
        fail("batch offered as forced below the cap");
      end
    end


    // The cap: a forced head is closed to both paths
    if (model.forced) begin
      if (!vba_block[head]) fail($sformatf("VBA %0d forced but not blocked", head));
      if (!bank_block[bank_a_of(head)] || !bank_block[bank_b_of(head)]) begin
        fail($sformatf("banks of VBA %0d forced but not blocked", head));
      end
    end
    // A cap lowered below the owed count is exempt until the count drains
    if (model.tick && model.owed <= model.cap_eff + 1) begin
      int owed_after;
      owed_after = model.owed + 1;
      if (ref_grant && (model.ref_count % 2 == 0) && model.owed > 0) owed_after--;
      if (owed_after > model.cap_eff + 1) begin
        fail($sformatf("%0d batches owed after a tick with cap %0d", owed_after, model.cap_eff));
      end
    end

    // Block and need only where refresh wants the banks
    for (int v = 0; v < num_vbas; v++) begin
      bit allowed;
      allowed = (v == head) && (model.owed > 0 || !model.swept || !model.run || model.head_forced);
      allowed = allowed || (model.in_window && v == model.window_vba);
      if (vba_block[v] && !allowed) fail($sformatf("VBA %0d blocked without a batch", v));
    end
    for (int b = 0; b < num_banks; b++) begin
      bit want_need;
      if (bank_block[b] != vba_block[vba_of(b)]) fail($sformatf("bank %0d block differs from its VBA", b));
      want_need = model.run && model.owed > 0 && vba_of(b) == head;
      if (want_need && !bank_need[b]) fail($sformatf("bank %0d not asked to close", b));
      if (bank_need[b] && !want_need && !vba_block[vba_of(b)]) fail($sformatf("bank %0d asked to close (owed %0d, head %0d, run %0d)", b, model.owed, head, model.run));
    end

    // A batch below the cap starts only on an idle VBA, and does start there
    for (int v = 0; v < num_vbas; v++) begin
      if (vba_block[v] && !block_last[v] && model.swept && !model.forced && v == head) begin
        if (!idle_last && !forced_last) fail($sformatf("batch started on busy VBA %0d", v));
      end
    end
    if (start_ok_last && head_last == head && !vba_block[head]) begin
      fail($sformatf("VBA %0d idle with a batch owed, but no batch started", head));
    end

    // Refreshing state
    for (int v = 0; v < num_vbas; v++) begin
      if (vba_refreshing[v] != model.refreshing(v, cycle)) begin
        fail($sformatf("o_vba_refreshing[%0d] %0d, expected %0d", v, vba_refreshing[v],
                       model.refreshing(v, cycle)));
      end
    end
    if (shadow != |vba_refreshing) fail("o_shadow differs from the refreshing VBAs");

    // Device deadline per bank
    if (deadline_check && model.swept) begin
      for (int b = 0; b < num_banks; b++) begin
        if (2 * longint'(cycle) - last_ref_tck[b] > 2 * longint'(deadline_cycles)) begin
          fail($sformatf("bank %0d: no REFPB for %0d cycles, limit %0d", b,
                         (2 * longint'(cycle) - last_ref_tck[b]) / 2, deadline_cycles));
          last_ref_tck[b] = 2 * longint'(cycle);
        end
      end
    end

    // Inputs of this cycle as the next cycle's reference
    block_last    = vba_block;
    head_last     = head;
    forced_last   = model.forced;
    idle_last     = vba_idle_inputs(head);
    start_ok_last = idle_last && model.run && model.owed > 0 && !model.in_window && !ref_grant;
  endfunction

  // Sweep batches are forced, so each one is issued within the bound of the
  // one before it, or of recovery. The bound applies once every bank is past
  // the tRFCpb of a REFPB issued before the reset.
  int sweep_mark;
  bit sweep_timed;
  bit recovered_last;

  function automatic void check_sweep();
    if (recovered_q && !recovered_last) begin
      sweep_mark  = cycle;
      sweep_timed = (2 * longint'(cycle) >= last_any_ref_tck + longint'(timing.t_rfcpb));
    end
    recovered_last = recovered_q;
    if (ref_grant && !model.swept && (model.ref_count % 2 == 1)) begin
      if (sweep_timed && cycle - sweep_mark > cap_bound(timing)) begin
        fail($sformatf("sweep batch took %0d cycles, bound %0d", cycle - sweep_mark, cap_bound(timing)));
      end
      sweep_mark = cycle + 1;
    end
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================
  task automatic step();
    int phase;
    @(negedge clk);
    cycle++;
    ref_grant     = 1'b0;
    issued        = '0;
    row_slot_used = 0;
    col_slot_used = 0;
    refresh_en_seen = refresh_en_q;
    refresh_en_q  = refresh_en;
    ref_cap_q     = ref_cap;
    recovered_q   = recovered;
    drive_status();
    #1;

    // The engine registers its enable, so it sees the value of the last cycle
    model.evaluate(cycle, refresh_en_seen, int'(timing.t_refipb));

    // Row-class slot in priority order
    phase = -1;
    if (ref_cmd.valid && ref_cmd.forced) begin
      phase = ref_phase();
      if (phase >= 0) grant_ref(phase);
    end
    row_path();
    column_path();
    if (ref_cmd.valid && !ref_cmd.forced && !row_slot_used && chance(grant_rate)) begin
      phase = ref_phase();
      if (phase >= 0) grant_ref(phase);
    end
    #1;

    check_cycle(phase);
    check_sweep();
    if (ref_grant && trace) begin
      $display("cycle %0d: REFPB bank %0d phase %0d forced %0d owed %0d", cycle, ref_cmd.bank, phase,
               ref_cmd.forced, model.owed);
    end
    model.step(cycle, refresh_en_seen, int'(ref_cap_q), int'(timing.t_refipb), int'(timing.t_rfcpb), ref_grant,
               (phase < 0) ? 0 : phase, vba_block[model.head_vba()]);

    // Counter events leave the engine a cycle after the model's cycle
    if (postpone_inc != exp_postpone_last) begin
      fail($sformatf("o_postpone_inc %0d, expected %0d", postpone_inc, exp_postpone_last));
    end
    if (forced_inc != exp_forced_inc_last) begin
      fail($sformatf("o_forced_inc %0d, expected %0d", forced_inc, exp_forced_inc_last));
    end
    exp_postpone_last   = model.exp_postpone;
    exp_forced_inc_last = model.exp_forced_inc;
    if (model.forced_wait > cap_bound(timing)) begin
      fail($sformatf("forced batch took %0d cycles, bound %0d", model.forced_wait, cap_bound(timing)));
    end
    admit();
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Core reset: requests are dropped, the DRAM keeps its state, and recovery
  // ends with PREA after a quiet window
  task automatic core_reset(int hold, int quiet);
    rst_n       = 1'b0;
    recovered   = 1'b0;
    recovered_q = 1'b0;
    ref_grant   = 1'b0;
    issued      = '0;
    env_clear_queues();
    repeat (hold) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    recovered_last = 1'b0;
    model.reset();
    exp_postpone_last   = 0;
    exp_forced_inc_last = 0;
    block_last    = '0;
    start_ok_last = 0;
    run_cycles(quiet);
    for (int b = 0; b < num_banks; b++) begin
      if (open[b]) do_pre(b);
    end
    recovered    = 1'b1;
    recovered_at = cycle;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic set_traffic(int col, int row, int hot, int hot_row, int grant);
    col_rate    = col;
    row_rate    = row;
    hot_bank    = hot;
    hot_row_vba = hot_row;
    grant_rate  = grant;
  endtask

  function automatic void report();
    $display("tb_refresh: %0d ticks, %0d batches, %0d postponed, %0d forced, longest forced wait %0d (bound %0d)",
             model.ticks, model.batches, model.postponements, model.forced_batches,
             model.max_forced_wait, cap_bound(timing));
  endfunction

  // Batch rate with no traffic: one batch per interval, started at its tick
  task automatic test_rate(int cycles);
    int expected;
    set_traffic(0, 0, -1, -1, 1000);
    core_reset(4, 20);
    run_cycles(cycles);
    expected = model.ticks;
    if (model.batches < expected - 1 || model.batches > expected) begin
      fail($sformatf("%0d batches in %0d intervals", model.batches, expected));
    end
    if (model.postponements != 0) fail("postponement with no traffic");
    if (expected < 8) fail("run too short to cover every VBA");
  endtask

  // Random traffic: postponement while busy, cap and deadline
  task automatic test_busy(int cycles, int col, int row, int min_postponed);
    set_traffic(col, row, -1, -1, 800);
    core_reset(4, 20);
    run_cycles(cycles);
    if (model.postponements < min_postponed) begin
      fail($sformatf("traffic postponed %0d batches, fewer than %0d", model.postponements, min_postponed));
    end
  endtask

  // One bank kept open with hits, or one VBA kept busy with rows
  task automatic test_cap(int cycles, int hot, int hot_row);
    set_traffic(100, 8, hot, hot_row, 800);
    core_reset(4, 20);
    run_cycles(cycles);
    if (model.forced_batches == 0) fail("no batch was forced");
  endtask

  // refresh_en off stops new batches; on again, the schedule resumes in order
  task automatic test_refresh_en(int cycles);
    int batches;
    int off_cycles;
    set_traffic(60, 10, -1, -1, 800);
    core_reset(4, 20);
    run_cycles(cycles / 4);
    for (int round = 0; round < 3; round++) begin
      refresh_en     = 1'b0;
      deadline_check = 0;
      batches        = model.batches;
      off_cycles     = int'(timing.t_refipb) * (2 + round);
      run_cycles(off_cycles);
      if (model.batches > batches + 1) fail("batches started with refresh disabled");
      if (model.owed != 0) fail("batches owed with refresh disabled");
      batches = model.batches;
      run_cycles(int'(timing.t_refipb) - 2);
      refresh_en = 1'b1;
      for (int b = 0; b < num_banks; b++) last_ref_tck[b] = 2 * longint'(cycle);
      deadline_check = 1;
      run_cycles(int'(timing.t_refipb) - 2);
      if (model.batches != batches) fail("batch owed before a whole interval after refresh_en");
      run_cycles(cycles / 4);
    end
  endtask

  // Sweep after reset, with resets in the sweep, in a batch and under traffic
  task automatic test_sweep(int rounds);
    set_traffic(80, 15, -1, -1, 800);
    for (int round = 0; round < rounds; round++) begin
      int quiet;
      quiet = 20 + $urandom_range(300);
      core_reset(1 + $urandom_range(5), quiet);
      if (round % 3 == 0) begin
        run_cycles($urandom_range(40));
      end else if (round % 3 == 1) begin
        run_cycles(int'(timing.t_refipb) + $urandom_range(int'(timing.t_refipb)));
      end else begin
        run_cycles(6 * int'(timing.t_refipb));
      end
      if (round % 3 == 2 && !swept) fail("sweep did not finish");
    end
  endtask

  // A cap lowered below the owed count forces the owed batches
  task automatic test_cap_lower(int cycles);
    set_traffic(150, 20, 3, -1, 800);
    ref_cap = 4'd7;
    core_reset(4, 20);
    run_cycles(cycles / 2);
    ref_cap = 4'd0;
    run_cycles(cycles / 2);
    if (model.forced_batches == 0) fail("no batch forced after lowering the cap");
    if (model.owed > 1) fail($sformatf("%0d batches still owed after lowering the cap", model.owed));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test_name;
    int    value;
    int    cycles;
    int    min_postponed;
    num_banks      = NUM_BANKS;
    num_vbas       = NUM_VBAS;
    cycle          = 0;
    errors         = 0;
    rst_n          = 1'b0;
    timing         = TIMING_DEFAULT;
    refresh_en     = 1'b1;
    ref_cap        = 4'd4;
    recovered      = 1'b0;
    refresh_en_q   = 1'b1;
    refresh_en_seen = 1'b1;
    exp_postpone_last = 0;
    exp_forced_inc_last = 0;
    ref_cap_q      = 4'd4;
    recovered_q    = 1'b0;
    issued         = '0;
    ref_grant      = 1'b0;
    row_pending    = '0;
    col_pending    = '0;
    bank_open      = '0;
    block_last     = '0;
    start_ok_last  = 0;
    deadline_check = 1;
    model          = new();
    env_init();
    set_traffic(0, 0, -1, -1, 1000);

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rate";
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("T_REFIPB=%d", value)) timing.t_refipb = tck_t'(value);
    if ($value$plusargs("T_RFCPB=%d", value)) timing.t_rfcpb = tck_t'(value);
    if ($value$plusargs("T_RREFD=%d", value)) timing.t_rrefd = short_tck_t'(value);
    if ($value$plusargs("T_WR=%d", value)) timing.t_wr = short_tck_t'(value);
    if ($value$plusargs("CAP=%d", value)) ref_cap = REF_CAP_W'(value);
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200_000;
    if (!$value$plusargs("MIN_POSTPONED=%d", min_postponed)) min_postponed = 1;

    // The device deadline holds for caps up to 7 while the bound is below
    // the interval; a larger cap acts as 7
    deadline_cycles = 16 * int'(timing.t_refipb);
    $display("tb_refresh: test %s, T_REFIPB %0d, cap %0d, bound %0d", test_name, timing.t_refipb, ref_cap,
             cap_bound(timing));

    repeat (3) @(negedge clk);
    case (test_name)
      "rate":      test_rate(cycles);
      "busy":      test_busy(cycles, 700, 12, min_postponed);
      "cap_hits":  test_cap(cycles, 5, -1);
      "cap_rows":  test_cap(cycles, -1, 6);
      "refresh_en": test_refresh_en(cycles);
      "sweep":     test_sweep(12);
      "cap_lower": test_cap_lower(cycles);
      default:     $fatal(1, "unknown test %s", test_name);
    endcase

    report();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
