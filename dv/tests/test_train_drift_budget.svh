// =============================================================================
// test_train_drift_budget.svh : drift round cost under column read streams
// =============================================================================

// =============================================================================
// Limits and windows
// =============================================================================
// Data cycles charged to one round at the reset timings (interface
// specification, Training and drift tracking, Bandwidth budget)
localparam real    BUDGET_ROUND_CHARGE      = 27.0;

// Both windows span the same number of refresh intervals, so refresh costs
// them alike and cancels from the difference
localparam int     TRAIN_BUDGET_INTERVALS  = 12;

// Half the reset period gives twice the rounds per window
localparam longint TRAIN_BUDGET_PERIOD     = 1400;

// =============================================================================
// Column read walk through the rows of one VBA
// =============================================================================
// One port reads whole 4 KB blocks without the row hint (ARLEN 63, ARSIZE 6,
// INCR, ARUSER 0), row after row of one VBA, and keeps a fixed number of
// bursts waiting on AR beyond those the port has accepted. Each row is
// preloaded just before its burst is submitted. With row_limit set, the
// walk goes back to row 0 when it reaches that row.
class train_row_walk;
  int       port;
  bit       pc;
  int       vba;
  int       row;
  int       waiting   = 4;
  int       ids       = 4;
  int       row_limit = 0;
  bit       stop;
  bit [5:0] next_id;
  longint   bursts;

  function new(int port, bit pc, int vba, int first_row);
    this.port = port;
    this.pc   = pc;
    this.vba  = vba;
    this.row  = first_row;
  endfunction

  function cou_axi_txn next(cou_env env);
    cou_axi_txn t;
    ext_preload_row(env, pc, vba, row);
    t       = new_read(next_id, block_address(pc, vba, 0, row, 0), 63);
    row     = row + 1;
    if (row_limit > 0 && row >= row_limit) row = 0;
    next_id = 6'((next_id + 1) % ids);
    bursts++;
    return t;
  endfunction

  function int on_ar(cou_env env);
    return env.port[port].ar_pend.size() + int'(env.port[port].ar_busy);
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (on_ar(env) < waiting) env.port[port].submit(next(env));
      env.wait_cycles(1);
    end
  endtask
endclass

// R beats of every port and tracking bursts of both pseudo-channels over
// one window
task automatic train_budget_window(cou_env env, longint cycles, output longint beats[4],
                                   output longint bursts[2]);
  longint beats_from[4];
  longint bursts_from[2];
  for (int p = 0; p < 4; p++) beats_from[p] = env.port[p].r_beats;
  for (int pc = 0; pc < 2; pc++) bursts_from[pc] = env.phy[pc].tracking_bursts;
  env.wait_cycles(cycles);
  for (int p = 0; p < 4; p++) beats[p] = env.port[p].r_beats - beats_from[p];
  for (int pc = 0; pc < 2; pc++) bursts[pc] = env.phy[pc].tracking_bursts - bursts_from[pc];
endtask

// =============================================================================
// Shared run
// =============================================================================
// Train on a random board with eyes that hold still, then start the four
// walks, ports 0 and 2 on PC0 and ports 1 and 3 on PC1. Windows with the
// tracker off (DRIFT_PERIOD 0) and with DRIFT_PERIOD 1400 take turns, two
// of each unless +BUDGET_PAIRS says otherwise. Each R beat is one data
// cycle of its pseudo-channel, so the beats lost over the rounds counted on
// the PHY (twelve bursts each) give the loss per round. At the reset period
// of 2800 the loss of each pseudo-channel must stay within 1% of its data
// cycles and within the charge that the specification gives a round.
task automatic train_budget_run(cou_env env, string label, int vbas[4], int first_row);
  localparam longint SETTLE = 4000;
  train_row_walk walks[4];
  bit            ok;
  longint        cycles;
  longint        window;
  int            pairs = 2;
  longint        off_total[2] = '{default: 0};
  longint        on_total[2] = '{default: 0};
  real           rounds_total[2] = '{default: 0.0};
  longint        lost_all = 0;
  real           rounds_all = 0.0;
  test_begin(env, 2000000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  void'($value$plusargs("BUDGET_PAIRS=%d", pairs));
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  train_check_centers(env, $sformatf("%s, after training", label));
  window = TRAIN_BUDGET_INTERVALS * longint'(env.dram[0].get_timing("T_REFIPB"));

  // Streams
  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    walks[p] = new(p, 1'(p % 2), vbas[p], first_row);
    fork
      walks[q].run(env);
    join_none
  end
  env.info($sformatf("%s: ports 0 to 3 read whole 4 KB blocks without the row hint through consecutive rows of PC0 VBA %0d, PC1 VBA %0d, PC0 VBA %0d and PC1 VBA %0d from row %0d, four bursts waiting on AR, %0d pairs of windows of %0d cycles",
                     label, vbas[0], vbas[1], vbas[2], vbas[3], first_row, pairs, window));

  // Tracker off, then at half the reset period, in turn
  for (int k = 0; k < pairs; k++) begin
    longint off_beats[4];
    longint on_beats[4];
    longint off_bursts[2];
    longint on_bursts[2];
    reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd0);
    env.wait_cycles(TRAIN_QUIET_CYCLES + SETTLE);
    train_budget_window(env, window, off_beats, off_bursts);

    // DRIFT_PERIOD = 0 abandons a running round, whose results never
    // complete, so the PHY model drops them before tracking restarts
    for (int pc = 0; pc < 2; pc++) env.phy[pc].round_clear_progress();
    reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'(TRAIN_BUDGET_PERIOD));
    env.wait_cycles(TRAIN_BUDGET_PERIOD);
    train_budget_window(env, window, on_beats, on_bursts);

    for (int pc = 0; pc < 2; pc++) begin
      longint off_pc = off_beats[pc] + off_beats[pc + 2];
      longint on_pc  = on_beats[pc] + on_beats[pc + 2];
      real    rounds = real'(on_bursts[pc]) / real'(TRAIN_ROUND_BURSTS);
      $display("%s pair %0d PC%0d: %0d R beats with the tracker off, %0d with DRIFT_PERIOD %0d over %.1f rounds, %.4f and %.4f beats per cycle, %.1f data cycles per round",
               label, k, pc, off_pc, on_pc, TRAIN_BUDGET_PERIOD, rounds, real'(off_pc) / real'(window),
               real'(on_pc) / real'(window), (rounds > 0.0) ? real'(off_pc - on_pc) / rounds : 0.0);
      if (off_bursts[pc] != 0) begin
        env.error($sformatf("%s pair %0d PC%0d: %0d tracking bursts in the window with DRIFT_PERIOD 0, expected none",
                            label, k, pc, off_bursts[pc]));
      end
      if (rounds < real'(window / TRAIN_DRIFT_PERIOD)) begin
        env.error($sformatf("%s pair %0d PC%0d: %.1f rounds in %0d cycles at DRIFT_PERIOD %0d, expected more than at the reset period (%0d)",
                            label, k, pc, rounds, window, TRAIN_BUDGET_PERIOD, window / TRAIN_DRIFT_PERIOD));
      end
      off_total[pc]    += off_pc;
      on_total[pc]     += on_pc;
      rounds_total[pc] += rounds;
    end
  end

  for (int p = 0; p < 4; p++) walks[p].stop = 1;
  test_finish(env);
  train_quiesce(env);

  // Loss per round of each pseudo-channel against the limits
  for (int pc = 0; pc < 2; pc++) begin
    real per_round;
    real share;
    if (rounds_total[pc] == 0.0) begin
      env.error($sformatf("%s PC%0d: no tracking round seen, so no loss per round", label, pc));
      continue;
    end
    per_round = real'(off_total[pc] - on_total[pc]) / rounds_total[pc];
    share     = per_round / real'(TRAIN_DRIFT_PERIOD);
    $display("%s PC%0d loss: %.1f data cycles per round over %.1f rounds, %.3f%% of the pseudo-channel's data cycles at DRIFT_PERIOD %0d (limit %.0f%%), charge %.0f data cycles",
             label, pc, per_round, rounds_total[pc], 100.0 * share, TRAIN_DRIFT_PERIOD, 100.0 * TRAIN_SHARE_MAX,
             BUDGET_ROUND_CHARGE);
    if (share > TRAIN_SHARE_MAX) begin
      env.error($sformatf("%s PC%0d: tracking takes %.1f data cycles per round, %.3f%% of the pseudo-channel's data cycles at DRIFT_PERIOD %0d, above %.0f%%",
                          label, pc, per_round, 100.0 * share, TRAIN_DRIFT_PERIOD, 100.0 * TRAIN_SHARE_MAX));
    end
    if (per_round > BUDGET_ROUND_CHARGE) begin
      env.error($sformatf("%s PC%0d: tracking takes %.1f data cycles per round, above the charge of %.0f", label,
                          pc, per_round, BUDGET_ROUND_CHARGE));
    end
    lost_all   += off_total[pc] - on_total[pc];
    rounds_all += rounds_total[pc];
  end
  if (rounds_all > 0.0) begin
    $display("%s both pseudo-channels: %.1f data cycles per round, %.3f%% at DRIFT_PERIOD %0d", label,
             real'(lost_all) / rounds_all, 100.0 * real'(lost_all) / rounds_all / real'(TRAIN_DRIFT_PERIOD),
             TRAIN_DRIFT_PERIOD);
  end
endtask

// =============================================================================
// train_budget_column_stream, train_budget_column_random
// =============================================================================
// column_stream: VBAs 2 and 5 on each pseudo-channel from row 1000.
// column_random: two different random VBAs on each pseudo-channel and a
// random first row.
task automatic test_train_budget_column_stream(cou_env env);
  int vbas[4] = '{2, 2, 5, 5};
  train_budget_run(env, "TRAIN_BUDGET_COLUMN_STREAM", vbas, 1000);
endtask

task automatic test_train_budget_column_random(cou_env env);
  int vbas[4];
  for (int pc = 0; pc < 2; pc++) begin
    vbas[pc]     = $urandom_range(7);
    vbas[pc + 2] = (vbas[pc] + 1 + $urandom_range(6)) % 8;
  end
  train_budget_run(env, "TRAIN_BUDGET_COLUMN_RANDOM", vbas, $urandom_range(12000));
endtask
