// =============================================================================
// test_train_drift.svh : drift tracking under client traffic
// =============================================================================

// =============================================================================
// Shared run
// =============================================================================
// Train on a random board, start drift at the given rates (taps per
// microsecond) and run client traffic for the given time. The tracking
// checks of the PHY model run from the end of training: every main tap
// within center_limit taps of its true center in every cycle, no main tap
// stepping by more than one, no update with a burst in flight, and every
// round's probe taps and main-tap moves as the window rules give them.
task automatic train_drift_run(cou_env env, string what, real rd_rate, real wr_rate, real micros,
                               test_traffic gen, int max_busy, real center_limit, output bit ok);
  test_flag      stop = new();
  train_counters counters = new();
  longint        cycles;
  longint        run_cycles = longint'(micros * TRAIN_CYCLES_PER_US);
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, center_limit, ok, cycles);
  if (!ok) return;
  train_check_centers(env, $sformatf("%s, after training", what));
  counters.clear(env);

  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(rd_rate, wr_rate);
  env.info($sformatf("%s: drift of %.3f read and %.3f write taps per us for %.0f us (%0d cycles)", what, rd_rate,
                     wr_rate, micros, run_cycles));
  stop.value = 0;
  fork
    train_traffic(env, gen, stop, max_busy);
  join_none
  env.wait_cycles(run_cycles);
  stop.value = 1;
  test_finish(env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.0, 0.0);
  train_quiesce(env);
  counters.check(env, what);
endtask

function automatic real train_drift_micros(real fallback);
  int micros;
  if ($value$plusargs("DRIFT_US=%d", micros)) return real'(micros);
  return fallback;
endfunction

// =============================================================================
// train_drift
// =============================================================================
// One tap per 10 us on every read and write eye for 210 us (21 taps) under
// random client traffic on every port.
task automatic test_train_drift(cou_env env);
  test_traffic gen;
  bit          ok;
  real         micros = train_drift_micros(210.0);
  test_begin(env, 1000000);
  gen = new(24);
  train_drift_run(env, "train_drift", 0.1, 0.1, micros, gen, 4, 2.0, ok);
  if (!ok) return;
  train_check_tracking(env, "train_drift", 1);
  for (int pc = 0; pc < 2; pc++) begin
    cou_phy_model phy = env.phy[pc];
    if (phy.rd_drift_total < 0.1 * micros - 0.5 || phy.wr_drift_total < 0.1 * micros - 0.5) begin
      env.error($sformatf("pc %0d: drift of %.2f read and %.2f write taps, expected %.1f", pc, phy.rd_drift_total,
                          phy.wr_drift_total, 0.1 * micros));
    end
    if (phy.main_updates[0] == 0 || phy.main_updates[1] == 0) begin
      env.error($sformatf("pc %0d: no read or no write main-tap updates under drift", pc));
    end
  end
endtask

// =============================================================================
// train_drift_write
// =============================================================================
// Only the write eyes drift, so only the write probes can see it. Traffic is
// mostly writes, read back by the scoreboard's later reads.
task automatic test_train_drift_write(cou_env env);
  test_traffic gen;
  bit          ok;
  real         micros = train_drift_micros(120.0);
  test_begin(env, 800000);
  gen = new(24);
  gen.write_pct = 80;
  train_drift_run(env, "train_drift_write", 0.0, 0.1, micros, gen, 4, 2.0, ok);
  if (!ok) return;
  train_check_tracking(env, "train_drift_write", 1);
  for (int pc = 0; pc < 2; pc++) begin
    cou_phy_model phy = env.phy[pc];
    if (phy.probe_writes == 0) env.error($sformatf("pc %0d: no probe writes while the write eyes drifted", pc));
    if (phy.main_updates[1] == 0) env.error($sformatf("pc %0d: no write main-tap updates under write drift", pc));
  end
endtask

// =============================================================================
// train_drift_collide
// =============================================================================
// The read eyes drift while four ports stream reads on PC0, so that read
// data is returning on every byte when the tracker's updates fall due. Each
// commit must land in the data cycle that its round keeps idle among the
// client bursts.
task automatic test_train_drift_collide(cou_env env);
  ext_stream streams[4];
  test_flag  stop = new();
  bit        ok;
  longint    cycles;
  real       micros = train_drift_micros(60.0);
  test_begin(env, 800000);
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.1, 0.0);

  for (int p = 0; p < 4; p++) begin
    streams[p]          = new(p);
    streams[p].pc_only  = 1;
    streams[p].pc_value = 0;
    streams[p].depth    = 16;
    streams[p].row_base = 200 + 4 * p;
    streams[p].rows     = 4;
    streams[p].preload(env);
  end
  fork
    streams[0].run(env);
    streams[1].run(env);
    streams[2].run(env);
    streams[3].run(env);
  join_none
  env.wait_cycles(longint'(micros * TRAIN_CYCLES_PER_US));
  for (int p = 0; p < 4; p++) streams[p].stop = 1;
  test_finish(env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.0, 0.0);
  train_quiesce(env);

  train_check_tracking(env, "train_drift_collide", 1);
  begin
    cou_phy_model phy = env.phy[0];
    env.info($sformatf("train_drift_collide: %0d of the %0d PC0 commits fell between client bursts, %0d on a data window, longest lag from a round's last probe result %0d cycles, worst read distance %.2f taps (limit 2)",
                       phy.commits_in_stream, phy.commits, phy.commit_violations, phy.max_lag,
                       phy.max_rd_distance));
    if (phy.commits_in_stream == 0) env.error("no PC0 commit fell between client bursts, so no commit was tested against the stream");
    if (phy.main_updates[0] == 0) env.error("no read main-tap updates on PC0 under drift");
  end
endtask

// =============================================================================
// train_drift_fast
// =============================================================================
// DRIFT_PERIOD halved to 1333 cycles (2.5 us) and drift at three times the
// requirement's rate, one tap per 3.3 us, to produce many more updates under
// heavier traffic. The target here is the update rules (one tap at most,
// never with a burst in flight) and zero client data errors. Centers and
// bandwidth are reported.
task automatic test_train_drift_fast(cou_env env);
  test_traffic gen;
  bit          ok;
  real         micros = train_drift_micros(40.0);
  test_begin(env, 600000);
  reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd1333);
  gen = new(24);
  train_drift_run(env, "train_drift_fast", 0.3, 0.3, micros, gen, 8, 64.0, ok);
  if (!ok) return;
  train_check_tracking(env, "train_drift_fast", 0, 0);
  for (int pc = 0; pc < 2; pc++) begin
    cou_phy_model phy = env.phy[pc];
    if (phy.main_updates[0] + phy.main_updates[1] < 72) begin
      env.error($sformatf("pc %0d: only %0d main-tap updates under fast drift", pc,
                          phy.main_updates[0] + phy.main_updates[1]));
    end
  end
endtask

// =============================================================================
// train_reset_drift
// =============================================================================
// Tracking under drift and client traffic, a core reset a few cycles after a
// probe burst of PC0 so that it lands inside a round, then retraining with
// the traffic waiting and tracking again. The PHY model checks every PHY
// control update throughout: no main or probe tap change with a burst of its
// kind in flight, and while tracking no main-tap step of more than one tap
// and every bit within two taps of its true center. Between the reset and
// the next train_start the tracker must stay idle. Drift is stopped from the
// reset until retraining ends, because nothing tracks it then.
task automatic train_reset_drift_run(cou_env env, string what, int max_delay);
  test_traffic   gen;
  test_flag      stop = new();
  train_counters counters = new();
  bit            ok;
  bit [31:0]     status;
  longint        cycles;
  longint        probes;
  longint        waited = 0;
  int            delay = $urandom_range(max_delay);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);

  // Tracking under traffic, then a reset inside a round. Traffic starts
  // after the first training, because the untrained PHY reads this board
  // wrongly.
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  train_check_centers(env, $sformatf("%s, first training", what));
  gen = new(16);
  stop.value = 0;
  fork
    train_traffic(env, gen, stop, 4);
  join_none
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.1, 0.1);
  env.wait_cycles(longint'(40.0 * TRAIN_CYCLES_PER_US));
  probes = env.phy[0].probe_reads + env.phy[0].probe_writes;
  while (env.phy[0].probe_reads + env.phy[0].probe_writes == probes && waited < 4 * TRAIN_DRIFT_PERIOD) begin
    env.wait_cycles(1);
    waited++;
  end
  if (waited >= 4 * TRAIN_DRIFT_PERIOD) env.error("no PC0 probe burst within four drift periods before the reset");
  env.wait_cycles(delay);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].close_figures(env.cycle);
  train_check_tracking(env, $sformatf("%s before the reset", what), 1);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.0, 0.0);
  env.info($sformatf("%s: core reset %0d cycles after a PC0 probe burst, PC0 round %0d accesses and %0d results in, %0d main updates so far",
                     what, delay, env.phy[0].round_accesses, env.phy[0].round_results,
                     env.phy[0].main_updates[0] + env.phy[0].main_updates[1]));
  env.core_reset(2 + $urandom_range(10));
  wait_ready(env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].expect_quiet(env.cycle, env.cycle);
  train_status(env, status);
  if (status[TRAIN_STATUS_DONE] || status[TRAIN_STATUS_BUSY] || status[TRAIN_STATUS_ERROR]) begin
    env.error($sformatf("STATUS after a core reset: expected init_done, train_busy and train_error 0, seen 0x%08h",
                        status));
  end

  // The tracker stays idle until trained again
  env.wait_cycles(3 * TRAIN_DRIFT_PERIOD);

  // Retraining with traffic waiting, and tracking again
  train_and_track(env, 3 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  env.info($sformatf("%s: retraining under traffic took %0d cycles", what, cycles));
  if (!ok) begin
    stop.value = 1;
    return;
  end
  train_check_centers(env, $sformatf("%s, retraining", what));
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.1, 0.1);
  counters.clear(env);
  env.wait_cycles(longint'(60.0 * TRAIN_CYCLES_PER_US));
  stop.value = 1;
  test_finish(env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.0, 0.0);
  train_quiesce(env);
  counters.check(env, what);
  train_check_tracking(env, what, 1);
endtask

task automatic test_train_reset_drift(cou_env env);
  test_begin(env, 1500000);
  train_reset_drift_run(env, "train_reset_drift", 40);
endtask

// =============================================================================
// train_reset_mid_round
// =============================================================================
// As train_reset_drift, with the core reset up to 450 cycles after a PC0
// probe burst, so that it falls among the round's accesses, its results,
// its shadow writes or the wait for its commit. The round is abandoned with
// its results, and retraining writes every shadow before its commits, so no
// shadow that the abandoned round wrote is committed by the tracker: the
// model checks every main-tap change after retraining against the rounds it
// saw probe.
task automatic test_train_reset_mid_round(cou_env env);
  test_begin(env, 1500000);
  train_reset_drift_run(env, "train_reset_mid_round", 450);
endtask

// =============================================================================
// train_drift_read_stream, train_drift_write_stream, train_drift_turn_stream
// =============================================================================
// Drift at one tap per 10 us on every read and write eye while four ports
// stream 512-byte bursts on both pseudo-channels: reads only, writes only,
// or each burst a read or a write at random, so the bus turns every few
// bursts. The pure streams are the worst cases for the turnarounds a round
// forces. Every commit's cycle is checked against the data windows, every
// bit within two taps, zero data errors, at most 1% of each
// pseudo-channel's data cycles and the probe interval at most 3198 cycles.
task automatic train_drift_stream_run(cou_env env, string what, int write_pct);
  ext_stream     streams[4];
  train_counters counters = new();
  bit            ok;
  longint        cycles;
  real           micros = train_drift_micros(120.0);
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  train_check_centers(env, $sformatf("%s, after training", what));
  for (int p = 0; p < 4; p++) begin
    streams[p]           = new(p);
    streams[p].depth     = 16;
    streams[p].row_base  = 200 + 4 * p;
    streams[p].rows      = 4;
    streams[p].write_pct = write_pct;
    streams[p].preload(env);
  end
  counters.clear(env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.1, 0.1);
  env.info($sformatf("%s: drift of 0.1 taps per us on every eye for %.0f us, streams %0d%% writes", what, micros,
                     write_pct));
  fork
    streams[0].run(env);
    streams[1].run(env);
    streams[2].run(env);
    streams[3].run(env);
  join_none
  env.wait_cycles(longint'(micros * TRAIN_CYCLES_PER_US));
  for (int p = 0; p < 4; p++) streams[p].stop = 1;
  test_finish(env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.0, 0.0);
  train_quiesce(env);
  counters.check(env, what);
  train_check_tracking(env, what, 1);
  for (int pc = 0; pc < 2; pc++) begin
    cou_phy_model phy = env.phy[pc];
    if (phy.commits == 0) env.error($sformatf("%s pc %0d: no commit while the eyes drifted", what, pc));
    if (phy.commits_in_stream == 0) begin
      env.error($sformatf("%s pc %0d: no commit fell between client bursts", what, pc));
    end
  end
endtask

task automatic test_train_drift_read_stream(cou_env env);
  test_begin(env, 900000);
  train_drift_stream_run(env, "train_drift_read_stream", 0);
endtask

task automatic test_train_drift_write_stream(cou_env env);
  test_begin(env, 900000);
  train_drift_stream_run(env, "train_drift_write_stream", 100);
endtask

task automatic test_train_drift_turn_stream(cou_env env);
  test_begin(env, 900000);
  train_drift_stream_run(env, "train_drift_turn_stream", 50);
endtask

// =============================================================================
// train_drift_reverse
// =============================================================================
// One tap per 10 us under random client traffic, each lane drifting its own
// way (read and write eyes of a lane opposite, neighbouring lanes opposite,
// the two pseudo-channels opposite), and every eye turning back half way.
// Besides the tracking checks, every main tap must follow its eye in both
// halves: its net move over a half lies within four taps (two at either
// end) of its eye's move.
task automatic train_drift_reverse_follow(cou_env env, string half, real rd_from[2][72], real wr_from[2][72],
                                          int rd_tap_from[2][72], int wr_tap_from[2][72]);
  int wrong = 0;
  for (int pc = 0; pc < 2; pc++) begin
    cou_phy_model phy = env.phy[pc];
    for (int d = 0; d < 72; d++) begin
      real rd_eye = phy.rd_center[d] - rd_from[pc][d];
      real wr_eye = phy.wr_center[d] - wr_from[pc][d];
      int  rd_tap = int'(phy.rd_main[d]) - rd_tap_from[pc][d];
      int  wr_tap = int'(phy.wr_main[d]) - wr_tap_from[pc][d];
      if (phy.abs_real(rd_tap - rd_eye) > 4.0 || phy.abs_real(wr_tap - wr_eye) > 4.0) begin
        if (wrong < 4) begin
          env.error($sformatf("%s, pc %0d DQ %0d: read eye moved %.2f and its tap %0d, write eye moved %.2f and its tap %0d",
                              half, pc, d, rd_eye, rd_tap, wr_eye, wr_tap));
        end
        wrong++;
      end
    end
  end
  env.info($sformatf("train_drift_reverse %s: %0d of 144 bits with a tap that did not follow its eye", half, wrong));
endtask

task automatic test_train_drift_reverse(cou_env env);
  test_traffic   gen;
  test_flag      stop = new();
  train_counters counters = new();
  bit            ok;
  longint        cycles;
  real           micros = train_drift_micros(160.0);
  longint        half = longint'(micros / 2.0 * TRAIN_CYCLES_PER_US);
  int            first = $urandom_range(1);
  real           rd_from[2][72];
  real           wr_from[2][72];
  int            rd_tap_from[2][72];
  int            wr_tap_from[2][72];
  test_begin(env, 1200000);
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  train_check_centers(env, "train_drift_reverse, after training");
  counters.clear(env);

  // Directions by lane
  for (int pc = 0; pc < 2; pc++) begin
    string lanes = "";
    env.phy[pc].set_drift(0.1, 0.1);
    for (int l = 0; l < 9; l++) begin
      real dir = ((l + pc + first) % 2 == 0) ? 1.0 : -1.0;
      env.phy[pc].set_lane_drift_dir(l, dir, -dir);
      lanes = {lanes, (dir > 0) ? "+" : "-"};
    end
    env.info($sformatf("train_drift_reverse pc %0d: read eyes of lanes 0 to 8 drift %s, write eyes the other way",
                       pc, lanes));
  end
  foreach (rd_from[pc, d]) begin
    rd_from[pc][d] = env.phy[pc].rd_center[d];
    wr_from[pc][d] = env.phy[pc].wr_center[d];
    rd_tap_from[pc][d] = env.phy[pc].rd_main[d];
    wr_tap_from[pc][d] = env.phy[pc].wr_main[d];
  end

  gen = new(24);
  stop.value = 0;
  fork
    train_traffic(env, gen, stop, 4);
  join_none
  env.wait_cycles(half);
  train_drift_reverse_follow(env, "first half", rd_from, wr_from, rd_tap_from, wr_tap_from);

  // Every eye turns back
  for (int pc = 0; pc < 2; pc++) env.phy[pc].reverse_drift();
  env.info($sformatf("train_drift_reverse: every eye turned back at cycle %0d", env.cycle));
  foreach (rd_from[pc, d]) begin
    rd_from[pc][d] = env.phy[pc].rd_center[d];
    wr_from[pc][d] = env.phy[pc].wr_center[d];
    rd_tap_from[pc][d] = env.phy[pc].rd_main[d];
    wr_tap_from[pc][d] = env.phy[pc].wr_main[d];
  end
  env.wait_cycles(half);
  train_drift_reverse_follow(env, "second half", rd_from, wr_from, rd_tap_from, wr_tap_from);

  stop.value = 1;
  test_finish(env);
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.0, 0.0);
  train_quiesce(env);
  counters.check(env, "train_drift_reverse");
  train_check_tracking(env, "train_drift_reverse", 1);
  for (int pc = 0; pc < 2; pc++) begin
    cou_phy_model phy = env.phy[pc];
    if (phy.rd_drift_total < 0.1 * micros - 0.5 || phy.wr_drift_total < 0.1 * micros - 0.5) begin
      env.error($sformatf("pc %0d: drift of %.2f read and %.2f write taps, expected %.1f", pc, phy.rd_drift_total,
                          phy.wr_drift_total, 0.1 * micros));
    end
  end
endtask
