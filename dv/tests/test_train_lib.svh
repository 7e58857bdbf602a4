// =============================================================================
// test_train_lib.svh : helpers of the training and drift tests
// =============================================================================

// =============================================================================
// Registers and limits (interface specification, Training and drift tracking)
// =============================================================================
localparam bit [11:0] TRAIN_REG_INFO     = 12'h018;
localparam bit [11:0] TRAIN_REG_RESULT   = 12'h400;
localparam bit [11:0] TRAIN_REG_UPDATES  = 12'h188;
localparam bit [11:0] TRAIN_REG_PROBES   = 12'h18C;
localparam int        TRAIN_STATUS_DONE  = 0;
localparam int        TRAIN_STATUS_READY = 1;
localparam int        TRAIN_STATUS_BUSY  = 2;
localparam int        TRAIN_STATUS_ERROR = 3;

// Training time with no client traffic waiting, from the train_start write
// to init_done
localparam longint    TRAIN_MAX_CYCLES   = 160000;

// Vref codes of the read Vref sweep
localparam int        TRAIN_VREF_FIRST   = 16;
localparam int        TRAIN_VREF_STEP    = 4;
localparam int        TRAIN_VREF_LAST    = 44;

// STATUS polling interval while training runs, in core cycles
localparam int        TRAIN_POLL_CYCLES  = 100;

// One microsecond in core cycles at 533 MHz
localparam real       TRAIN_CYCLES_PER_US = 533.0;

// Tracking limits at the reset values of DRIFT_PERIOD and DRIFT_BUDGET: the
// share of data-bus cycles, and the longest time between two probes of one
// edge of one bit (6 us)
localparam real       TRAIN_SHARE_MAX     = 0.01;
localparam longint    TRAIN_PROBE_GAP_MAX = 3198;

// Reset DRIFT_PERIOD, and the bursts of one round (four probe reads, four
// probe writes and their read-backs)
localparam longint    TRAIN_DRIFT_PERIOD  = 2800;
localparam longint    TRAIN_ROUND_BURSTS  = 12;

// Time from DRIFT_PERIOD = 0 until the accesses in progress have returned and
// a round that had written a shadow has committed, with no other request
// pending and the reset timings
localparam int        TRAIN_QUIET_CYCLES  = 512;

// =============================================================================
// Board
// =============================================================================
// Random skews and eyes on both pseudo-channels. The half-widths and the
// Vref slope vary per seed inside the range in which every bit keeps a
// window at some Vref code of the sweep.
function automatic void train_random_board(cou_env env);
  real half  = 6 + $urandom_range(3);
  real write = 6 + $urandom_range(3);
  real slope = 3 + $urandom_range(1);
  for (int pc = 0; pc < 2; pc++) begin
    env.phy[pc].eye_half_width     = half;
    env.phy[pc].write_half_width   = write;
    env.phy[pc].vref_taps_per_code = slope;
    env.phy[pc].randomize_board();
  end
  env.info($sformatf("board: read half-width %.0f taps, write half-width %.0f taps, %.0f Vref codes per tap",
                     half, write, slope));
endfunction

// Skews small enough that the reset settings (gate 0, taps 32, Vref 32) lie
// inside every eye, for tests with client traffic before training
function automatic void train_mild_board(cou_env env);
  for (int pc = 0; pc < 2; pc++) begin
    env.phy[pc].gate_skew_max    = 0;
    env.phy[pc].rd_lane_spread   = 2;
    env.phy[pc].rd_bit_spread    = 1;
    env.phy[pc].wr_lane_spread   = 2;
    env.phy[pc].wr_bit_spread    = 1;
    env.phy[pc].vref_base_spread = 4;
    env.phy[pc].vref_bit_spread  = 2;
    env.phy[pc].randomize_board();
  end
endfunction

// =============================================================================
// Expected training outcome, from the specification's rules and the model's eye
// =============================================================================
class train_expect;
  int gate[9];
  int vref;
  int rd_tap[72];
  int wr_tap[72];
  int rd_width[72];
  int wr_width[72];
  int rd_worst;
  int wr_worst;
  bit failed;
  string why;

  // Longest run of passing taps, the lowest on a tie
  static function void window(bit pass[64], output int lo, output int hi);
    int run_lo = -1;
    lo = -1;
    hi = -2;
    for (int t = 0; t <= 64; t++) begin
      if (t < 64 && pass[t]) begin
        if (run_lo < 0) run_lo = t;
      end else if (run_lo >= 0) begin
        if (t - 1 - run_lo > hi - lo) begin
          lo = run_lo;
          hi = t - 1;
        end
        run_lo = -1;
      end
    end
  endfunction

  function void compute(cou_phy_model phy);
    int best_worst = -1;
    failed = 0;
    for (int l = 0; l < 9; l++) gate[l] = phy.gate_skew[l];

    // Write deskew
    wr_worst = 64;
    for (int d = 0; d < 72; d++) begin
      bit pass[64];
      int lo;
      int hi;
      for (int t = 0; t < 64; t++) pass[t] = phy.write_ok(d, t);
      window(pass, lo, hi);
      if (lo < 0) begin
        failed = 1;
        why = $sformatf("DQ %0d has no write window", d);
        return;
      end
      wr_tap[d] = (lo + hi) / 2;
      wr_width[d] = hi - lo + 1;
      if (wr_width[d] < wr_worst) wr_worst = wr_width[d];
    end

    // Read Vref sweep, the largest worst-bit width and the lowest code on a tie
    for (int v = TRAIN_VREF_FIRST; v <= TRAIN_VREF_LAST; v += TRAIN_VREF_STEP) begin
      int worst = 64;
      int tap[72];
      int width[72];
      for (int d = 0; d < 72; d++) begin
        bit pass[64];
        int lo;
        int hi;
        for (int t = 0; t < 64; t++) pass[t] = phy.read_ok(d, t, v);
        window(pass, lo, hi);
        width[d] = (lo < 0) ? 0 : hi - lo + 1;
        tap[d] = (lo < 0) ? 0 : (lo + hi) / 2;
        if (width[d] < worst) worst = width[d];
      end
      if (worst > best_worst) begin
        best_worst = worst;
        vref = v;
        rd_tap = tap;
        rd_width = width;
      end
    end
    rd_worst = best_worst;
    if (best_worst == 0) begin
      failed = 1;
      why = "a read bit has no window at the chosen Vref";
    end
  endfunction
endclass

// =============================================================================
// Training runs
// =============================================================================
task automatic train_status(cou_env env, output bit [31:0] status);
  reg_read(env, cou_ref_model::REG_STATUS, status);
endtask

// Write CTRL.train_start with the other CTRL fields at their reset values
task automatic train_start(cou_env env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].arm_rules();
  reg_write(env, cou_ref_model::REG_CTRL, 32'h0000_0103);
endtask

// Start training and wait for init_done or train_error. cycles is the time
// from the start of the train_start write to the STATUS read that saw the
// end, so it is late by up to one poll.
task automatic train_run(cou_env env, longint limit, output bit ok, output longint cycles,
                         input bit expect_error = 0);
  bit [31:0] status;
  longint    start = env.cycle;
  ok = 0;
  train_start(env);
  forever begin
    env.wait_cycles(TRAIN_POLL_CYCLES);
    train_status(env, status);
    cycles = env.cycle - start;
    if (status[TRAIN_STATUS_DONE] && !status[TRAIN_STATUS_BUSY]) begin
      bit [31:0] info;
      reg_read(env, TRAIN_REG_INFO, info);
      if (!info[18] || info[16] || status[TRAIN_STATUS_ERROR]) begin
        env.error($sformatf("training done: expected TRAIN_INFO done and no error, seen TRAIN_INFO 0x%08h STATUS 0x%08h",
                            info, status));
      end
      if (env.phy[1].trained_at < 0) begin
        env.error("training done, but the PHY model saw no full set of PC1 main taps after its last Vref update, so the step and round checks never armed");
      end else begin
        env.info($sformatf("step and round checks armed at cycle %0d, %0d cycles before init_done was read",
                           env.phy[1].trained_at, env.cycle - env.phy[1].trained_at));
      end
      ok = 1;
      break;
    end
    if (status[TRAIN_STATUS_ERROR] && !status[TRAIN_STATUS_BUSY] && !expect_error) begin
      bit [31:0] info;
      reg_read(env, TRAIN_REG_INFO, info);
      env.error($sformatf("training ended with train_error after %0d cycles, TRAIN_INFO 0x%08h (step %0d, pc %0d, lane or bit %0d)",
                          cycles, info, info[2:0], info[3], info[10:4]));
      break;
    end
    if (status[TRAIN_STATUS_ERROR] && !status[TRAIN_STATUS_BUSY]) break;
    if (cycles > limit) begin
      env.error($sformatf("training not done %0d cycles after train_start, STATUS 0x%08h", cycles, status));
      break;
    end
  end
endtask

// Train, then arm the tracking checks
task automatic train_and_track(cou_env env, longint limit, real center_limit, output bit ok,
                               output longint cycles);
  train_run(env, limit, ok, cycles);
  if (ok) begin
    for (int pc = 0; pc < 2; pc++) env.phy[pc].arm_tracking(env.cycle, center_limit);
  end
endtask

// =============================================================================
// Results
// =============================================================================
// Trained state against the true eye centers, with the figure on one line
function automatic void train_check_centers(cou_env env, string what, real limit = 1.0);
  real rd_all   = 0;
  real wr_all   = 0;
  int  gate_bad = 0;
  string where_rd;
  string where_wr;
  for (int pc = 0; pc < 2; pc++) begin
    real rd;
    real wr;
    int  gates;
    int  rd_bit;
    int  wr_bit;
    env.phy[pc].center_errors(rd, wr, gates, rd_bit, wr_bit);
    gate_bad += gates;
    if (rd >= rd_all) begin
      rd_all = rd;
      where_rd = $sformatf("pc %0d DQ %0d tap %0d center %.2f", pc, rd_bit, env.phy[pc].rd_main[rd_bit],
                           env.phy[pc].rd_center[rd_bit]);
    end
    if (wr >= wr_all) begin
      wr_all = wr;
      where_wr = $sformatf("pc %0d DQ %0d tap %0d center %.2f", pc, wr_bit, env.phy[pc].wr_main[wr_bit],
                           env.phy[pc].wr_center[wr_bit]);
    end
  end
  env.info($sformatf("%s: worst read distance %.2f taps (%s), worst write distance %.2f taps (%s), %0d of 18 gate offsets wrong, limit %.1f",
                     what, rd_all, where_rd, wr_all, where_wr, gate_bad, limit));
  if (rd_all > limit) env.error($sformatf("%s: read tap %.2f taps from its true center (%s)", what, rd_all, where_rd));
  if (wr_all > limit) env.error($sformatf("%s: write tap %.2f taps from its true center (%s)", what, wr_all, where_wr));
  if (gate_bad != 0) env.error($sformatf("%s: %0d gate offsets differ from the true arrival skew", what, gate_bad));
endfunction

// PHY state and TRAIN_RESULT against the outcome that the specification's
// rules give on the model's eyes
task automatic train_check_results(cou_env env);
  for (int pc = 0; pc < 2; pc++) begin
    train_expect  e   = new();
    cou_phy_model phy = env.phy[pc];
    bit [31:0]    word;
    bit [31:0]    gates = '0;
    int           wrong = 0;
    e.compute(phy);
    if (e.failed) begin
      env.error($sformatf("pc %0d: the board leaves no window (%s), so the test cannot decide", pc, e.why));
      continue;
    end

    // PHY state
    for (int l = 0; l < 9; l++) begin
      gates[3*l+:3] = 3'(e.gate[l]);
      if (phy.gate[l] != e.gate[l]) wrong++;
    end
    if (phy.vref != e.vref) wrong++;
    for (int d = 0; d < 72; d++) begin
      if (phy.rd_main[d] != e.rd_tap[d] || phy.wr_main[d] != e.wr_tap[d]) begin
        if (wrong < 4) begin
          env.error($sformatf("pc %0d DQ %0d: trained read tap %0d write tap %0d, expected %0d and %0d",
                              pc, d, phy.rd_main[d], phy.wr_main[d], e.rd_tap[d], e.wr_tap[d]));
        end
        wrong++;
      end
    end
    env.info($sformatf("pc %0d: Vref %0d (expected %0d), worst-bit read width %0d, write width %0d, %0d PHY settings differ from the expected outcome",
                       pc, phy.vref, e.vref, e.rd_worst, e.wr_worst, wrong));
    if (wrong != 0) env.error($sformatf("pc %0d: %0d PHY settings differ from the expected training outcome", pc, wrong));

    // Result window
    reg_expect(env, TRAIN_REG_RESULT + 12'(4 * (128 * pc)), gates, $sformatf("TRAIN_RESULT pc %0d gates", pc));
    reg_expect(env, TRAIN_REG_RESULT + 12'(4 * (128 * pc + 1)),
               {9'd0, 7'(e.wr_worst), 1'b0, 7'(e.rd_worst), 2'b0, 6'(e.vref)},
               $sformatf("TRAIN_RESULT pc %0d Vref and worst widths", pc));
    for (int d = 0; d < 72; d++) begin
      reg_expect(env, TRAIN_REG_RESULT + 12'(4 * (128 * pc + 8 + d)),
                 {1'b0, 7'(e.wr_width[d]), 1'b0, 7'(e.rd_width[d]), 2'b0, 6'(e.wr_tap[d]), 2'b0, 6'(e.rd_tap[d])},
                 $sformatf("TRAIN_RESULT pc %0d DQ %0d", pc, d));
    end
  end
endtask

// =============================================================================
// Traffic
// =============================================================================
// Random column traffic on every port until stopped
task automatic train_traffic(cou_env env, test_traffic gen, test_flag stop, int max_busy);
  while (!stop.value) begin
    for (int p = 0; p < 4; p++) begin
      if (env.port[p].busy() < max_busy) env.port[p].submit(gen.next());
    end
    env.wait_cycles(1);
  end
endtask

function automatic longint train_responses(cou_env env);
  longint n = 0;
  for (int p = 0; p < 4; p++) n += env.port[p].responses;
  return n;
endfunction

// =============================================================================
// Stopping the tracker
// =============================================================================
// Software stops tracking by writing DRIFT_PERIOD = 0 with its own traffic
// drained. The tracker writes no probe tap from the cycle after the register
// write, which lies before the end of the APB transfer, and its accesses in
// progress have returned, and a round that had written a shadow has made its
// commit, within TRAIN_QUIET_CYCLES of the write. The PHY model flags any
// update or maintenance burst past those points, and DRIFT_PROBES must then
// stay still. The measurement of bus use and
// probe intervals ends at the write.
task automatic train_quiesce(cou_env env);
  bit [31:0] first;
  bit [31:0] second;
  longint    written;
  for (int pc = 0; pc < 2; pc++) env.phy[pc].close_figures(env.cycle);
  reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd0);
  written = env.cycle;
  for (int pc = 0; pc < 2; pc++) env.phy[pc].expect_quiet(written, written + TRAIN_QUIET_CYCLES);
  env.wait_cycles(TRAIN_QUIET_CYCLES);
  reg_read(env, TRAIN_REG_PROBES, first);
  env.wait_cycles(TRAIN_QUIET_CYCLES);
  reg_read(env, TRAIN_REG_PROBES, second);
  if (first != second) begin
    env.error($sformatf("DRIFT_PROBES went from %0d to %0d more than %0d cycles after DRIFT_PERIOD = 0", first,
                        second, TRAIN_QUIET_CYCLES));
  end
endtask

// End of a test that leaves the block trained: client traffic drained,
// tracking stopped
task automatic train_finish(cou_env env);
  test_finish(env);
  train_quiesce(env);
endtask

// =============================================================================
// Tracking figures
// =============================================================================
// Figures of both pseudo-channels, one line per pseudo-channel, then the
// test's figures on one line (worst of the two). Client data errors, gate
// and Vref updates and missing tracking bursts fail on every run. The share
// of data-bus cycles (tracking bursts, and with the turnarounds they add)
// and the longest probe interval are checked against their limits when
// asked, since they hold at the reset values of DRIFT_PERIOD and
// DRIFT_BUDGET only.
function automatic void train_check_tracking(cou_env env, string what, bit check_share, bit check_gap = 1);
  real    share = 0;
  real    share_turns = 0;
  real    rd_distance = 0;
  real    wr_distance = 0;
  real    rd_drift = 0;
  real    wr_drift = 0;
  longint rd_gap = 0;
  longint wr_gap = 0;
  longint errors = 0;
  longint updates = 0;
  int     step = 0;
  for (int pc = 0; pc < 2; pc++) begin
    cou_phy_model phy = env.phy[pc];
    env.info($sformatf("%s pc %0d: %s", what, pc, phy.tracking_summary(env.cycle)));
    if (phy.client_errors() != 0) begin
      env.error($sformatf("%s pc %0d: %0d client data errors, first at %s", what, pc, phy.client_errors(),
                          phy.first_client_error));
    end
    if (phy.tracking_bursts == 0) env.error($sformatf("%s pc %0d: no tracking bursts seen", what, pc));

    // Drift rounds against the reference windows
    env.info($sformatf("%s pc %0d rounds: %s", what, pc, phy.round_summary()));
    if (phy.rounds_done == 0 || phy.moves_checked == 0) begin
      env.error($sformatf("%s pc %0d: the round checks saw %0d finished rounds and %0d main-tap updates, so they did not run",
                          what, pc, phy.rounds_done, phy.moves_checked));
    end
    if (phy.figures_end < 0) env.error($sformatf("%s pc %0d: probe intervals not measured", what, pc));

    // The tracker moves main and probe taps only
    if (phy.other_updates != 0) begin
      env.error($sformatf("%s pc %0d: %0d gate or Vref updates while tracking", what, pc, phy.other_updates));
    end
    // One round per period, with one round of allowance at either end of
    // the measurement
    if (check_share && phy.tracking_bursts >
        TRAIN_ROUND_BURSTS * (phy.tracking_cycles(env.cycle) / TRAIN_DRIFT_PERIOD + 2)) begin
      env.error($sformatf("%s pc %0d: %0d tracking bursts in %0d cycles, more than %0d per %0d cycles", what, pc,
                          phy.tracking_bursts, phy.tracking_cycles(env.cycle), TRAIN_ROUND_BURSTS,
                          TRAIN_DRIFT_PERIOD));
    end
    if (check_share && phy.tracking_share_turns(env.cycle) > TRAIN_SHARE_MAX) begin
      env.error($sformatf("%s pc %0d: tracking used %.3f%% of data-bus cycles with its turnarounds (%.3f%% in bursts), above %.0f%%",
                          what, pc, 100.0 * phy.tracking_share_turns(env.cycle),
                          100.0 * phy.tracking_share(env.cycle), 100.0 * TRAIN_SHARE_MAX));
    end
    for (int w = 0; w < 2; w++) begin
      string eye = (w == 1) ? "write" : "read";
      if (check_gap && phy.probe_interval_max[w] > TRAIN_PROBE_GAP_MAX) begin
        env.error($sformatf("%s pc %0d: an edge of the %s eye of DQ %0d went %0d cycles without a probe (up to cycle %0d), above %0d (6 us)",
                            what, pc, eye, phy.probe_interval_bit[w], phy.probe_interval_max[w],
                            phy.probe_interval_at[w], TRAIN_PROBE_GAP_MAX));
      end
    end

    if (phy.tracking_share(env.cycle) > share) share = phy.tracking_share(env.cycle);
    if (phy.tracking_share_turns(env.cycle) > share_turns) share_turns = phy.tracking_share_turns(env.cycle);
    if (phy.max_rd_distance > rd_distance) rd_distance = phy.max_rd_distance;
    if (phy.max_wr_distance > wr_distance) wr_distance = phy.max_wr_distance;
    if (phy.rd_drift_total > rd_drift) rd_drift = phy.rd_drift_total;
    if (phy.wr_drift_total > wr_drift) wr_drift = phy.wr_drift_total;
    if (phy.probe_interval_max[0] > rd_gap) rd_gap = phy.probe_interval_max[0];
    if (phy.probe_interval_max[1] > wr_gap) wr_gap = phy.probe_interval_max[1];
    if (phy.max_step > step) step = phy.max_step;
    errors += phy.client_errors();
    updates += phy.main_updates[0] + phy.main_updates[1];
  end
  env.info($sformatf("%s figures: drift read %.1f write %.1f taps, worst distance read %.2f write %.2f taps, %0d main updates, largest step %0d, client data errors %0d, tracking %.3f%% of data-bus cycles, %.3f%% with turnarounds (limit %.0f%%), longest probe interval read %0d write %0d cycles (limit %0d)",
                     what, rd_drift, wr_drift, rd_distance, wr_distance, updates, step, errors, 100.0 * share,
                     100.0 * share_turns, 100.0 * TRAIN_SHARE_MAX, rd_gap, wr_gap, TRAIN_PROBE_GAP_MAX));
endfunction

// =============================================================================
// DRIFT_UPDATES and DRIFT_PROBES against the PHY model's counts
// =============================================================================
// The counters are cleared once tracking is armed and read at the end. The
// model's counts are taken before and after each APB access, because the
// clear and the read land at some cycle in between, so each counter must
// lie in the bracket that gives. A probe access may be counted when it is
// requested, before its bursts reach the PHY, and each pseudo-channel has
// at most the twelve accesses of one round outstanding, so the probe bracket
// is widened by PROBE_SLACK at either end. A main-tap update is counted at
// its shadow write, as the model counts it.
class train_counters;
  localparam int PROBE_SLACK = 24;

  longint updates_before_clear;
  longint updates_after_clear;
  longint probes_before_clear;
  longint probes_after_clear;

  static function longint updates(cou_env env);
    return env.phy[0].main_updates[0] + env.phy[0].main_updates[1] + env.phy[1].main_updates[0] +
           env.phy[1].main_updates[1];
  endfunction

  static function longint probes(cou_env env);
    return env.phy[0].tracking_bursts + env.phy[1].tracking_bursts;
  endfunction

  task clear(cou_env env);
    updates_before_clear = updates(env);
    probes_before_clear  = probes(env);
    reg_write(env, TRAIN_REG_UPDATES, 32'h0);
    reg_write(env, TRAIN_REG_PROBES, 32'h0);
    updates_after_clear  = updates(env);
    probes_after_clear   = probes(env);
  endtask

  task check(cou_env env, string what);
    bit [31:0] seen_updates;
    bit [31:0] seen_probes;
    longint    updates_low  = updates(env) - updates_after_clear;
    longint    probes_low   = probes(env) - probes_after_clear - PROBE_SLACK;
    longint    updates_high;
    longint    probes_high;
    reg_read(env, TRAIN_REG_UPDATES, seen_updates);
    reg_read(env, TRAIN_REG_PROBES, seen_probes);
    updates_high = updates(env) - updates_before_clear;
    probes_high  = probes(env) - probes_before_clear + PROBE_SLACK;
    env.info($sformatf("%s: DRIFT_UPDATES %0d (model %0d to %0d), DRIFT_PROBES %0d (model %0d to %0d)", what,
                       seen_updates, updates_low, updates_high, seen_probes, probes_low, probes_high));
    if (seen_updates < updates_low || seen_updates > updates_high) begin
      env.error($sformatf("%s: DRIFT_UPDATES %0d, expected %0d to %0d from the PHY control updates seen", what,
                          seen_updates, updates_low, updates_high));
    end
    if (seen_probes < probes_low || seen_probes > probes_high) begin
      env.error($sformatf("%s: DRIFT_PROBES %0d, expected %0d to %0d from the maintenance bursts seen", what,
                          seen_probes, probes_low, probes_high));
    end
  endtask
endclass
