// =============================================================================
// test_train_drift_vba7.svh : drift round cost beside a client stream on VBA 7
// =============================================================================

// =============================================================================
// train_drift_vba7_stream
// =============================================================================
// Eyes that hold still. After training, ports 0 and 1 read whole 4 KB blocks
// without the row hint (ARLEN 63, ARSIZE 6, INCR, ARUSER 0) through
// consecutive rows of VBA 7 of PC0 and PC1, whose two banks hold the
// maintenance row, and ports 2 and 3 do the same on a random other VBA of
// PC0 and PC1. Rows stay below 16000 and every port keeps four bursts
// waiting on AR with RREADY high.
//
// Windows of twelve refresh intervals (12 x T_REFIPB) with DRIFT_PERIOD 0
// and 1400 (or +VBA7_PERIOD) take turns, three of each unless +VBA7_PAIRS
// says otherwise. Window starts are sixteen intervals apart, two whole
// turns of the eight VBAs, so every window holds the same refresh batches,
// and the first starts sixteen intervals after the streams. The data cycles
// a round takes from its pseudo-channel are the beats per cycle lost with
// tracking on, times the window, over the rounds of that pseudo-channel in
// the window. Each pseudo-channel is judged on its own two ports. The
// rounds are counted from the period (window / period), or from the probe
// and read-back bursts at the PHY (twelve a round) when fewer ran, because
// a round that outlasts the period delays the next one and the period
// would then count rounds that never ran. At the reset period of 2800 the
// loss must be at most 1% of the pseudo-channel's data cycles (28) and at
// most the charge of a round (27), both from the interface specification,
// Bandwidth budget. The spread of the windows with tracking off, in the
// same units, gives the noise of the measurement.
//
// Every complete round of the command trace is checked by the rules of
// train_drift_write_loss: at most one read-to-write and one write-to-read
// turn from the column command before the round's first access to the one
// after its last (client reads here), the four probe writes with no other
// column command between them and within four consecutive cycles (five
// when the group opens the row itself), and row 16383 activated at most
// once in each of banks 11 and 15 after the bank's first access of the
// round, an activate after a REFPB of the bank with no client row opened
// between aside.
task automatic test_train_drift_vba7_stream(cou_env env);
  localparam int     INTERVALS    = 12;
  localparam int     SPACING      = 16;
  localparam int     ROW_LIMIT    = 16000;
  localparam real    ROUND_CHARGE = 27.0;
  string            label = "TRAIN_DRIFT_VBA7_STREAM";
  train_row_walk    walks[4];
  train_round_trace trace;
  int               vbas[4];
  int               first_rows[4];
  bit               ok;
  longint           cycles;
  longint           interval;
  longint           window;
  longint           next_start;
  int               pairs = 3;
  longint           period = 1400;
  real              rounds;
  longint           off_beats[2][$];
  longint           on_beats[2][$];
  real              phy_rounds[2][$];
  void'($value$plusargs("VBA7_PAIRS=%d", pairs));
  void'($value$plusargs("VBA7_PERIOD=%d", period));
  if (pairs < 2) begin
    env.error($sformatf("+VBA7_PAIRS=%0d: two pairs at least are needed to state the noise", pairs));
    return;
  end

  // Placement
  vbas[0] = 7;
  vbas[1] = 7;
  vbas[2] = $urandom_range(6);
  vbas[3] = $urandom_range(6);
  for (int p = 0; p < 4; p++) first_rows[p] = $urandom_range(ROW_LIMIT - 1);

  test_begin(env, 2 * TRAIN_MAX_CYCLES + (2 * pairs + 1) * SPACING * 4157 + 200000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  train_check_centers(env, $sformatf("%s, after training", label));
  interval = longint'(env.dram[0].get_timing("T_REFIPB"));
  window   = INTERVALS * interval;
  rounds   = real'(window) / real'(period);
  if (period < TRAIN_QUIET_CYCLES || period > window) begin
    env.error($sformatf("+VBA7_PERIOD=%0d: expected %0d to %0d", period, TRAIN_QUIET_CYCLES, window));
    return;
  end

  // Streams and the command trace
  trace = new(env, label);
  fork
    trace.run();
  join_none
  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    walks[p]           = new(p, 1'(p % 2), vbas[p], first_rows[p]);
    walks[p].row_limit = ROW_LIMIT;
    fork
      walks[q].run(env);
    join_none
  end
  env.info($sformatf("%s: ports 0 to 3 read whole 4 KB blocks without the row hint through consecutive rows of PC0 VBA %0d, PC1 VBA %0d, PC0 VBA %0d and PC1 VBA %0d from rows %0d %0d %0d %0d, four bursts waiting on AR, %0d pairs of windows of %0d cycles",
                     label, vbas[0], vbas[1], vbas[2], vbas[3], first_rows[0], first_rows[1], first_rows[2],
                     first_rows[3], pairs, window));

  // Tracker off and on in turn
  next_start = env.cycle + SPACING * interval;
  for (int k = 0; k < 2 * pairs; k++) begin
    bit     on = (k % 2 == 1);
    longint beats[4];
    longint bursts[2];
    if (on) begin
      for (int pc = 0; pc < 2; pc++) env.phy[pc].round_clear_progress();
      reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'(period));
    end else begin
      reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd0);
    end
    if (next_start - env.cycle < TRAIN_QUIET_CYCLES + period) begin
      env.error($sformatf("window %0d: only %0d cycles to settle before its start", k, next_start - env.cycle));
    end
    if (!on) begin
      env.wait_cycles(TRAIN_QUIET_CYCLES);
      trace.close();
    end
    env.wait_cycles(next_start - env.cycle);
    train_budget_window(env, window, beats, bursts);
    next_start += SPACING * interval;

    for (int pc = 0; pc < 2; pc++) begin
      longint pc_beats = beats[pc] + beats[pc + 2];
      real    seen     = real'(bursts[pc]) / real'(TRAIN_ROUND_BURSTS);
      $display("%s window %0d PC%0d, DRIFT_PERIOD %0d: %0d R beats, %.4f per cycle, %.2f rounds at the PHY",
               label, k, pc, on ? period : 0, pc_beats, real'(pc_beats) / real'(window), seen);
      if (on) begin
        on_beats[pc].push_back(pc_beats);
        phy_rounds[pc].push_back(seen);
        if (seen < 1.0) begin
          env.error($sformatf("%s window %0d PC%0d: %.2f rounds at the PHY with DRIFT_PERIOD %0d, expected %.2f",
                              label, k, pc, seen, period, rounds));
        end
      end else begin
        off_beats[pc].push_back(pc_beats);
        if (bursts[pc] != 0) begin
          env.error($sformatf("%s window %0d PC%0d: %0d tracking bursts with DRIFT_PERIOD 0, expected none", label,
                              k, pc, bursts[pc]));
        end
      end
    end
  end

  for (int p = 0; p < 4; p++) walks[p].stop = 1;
  test_finish(env);
  train_quiesce(env);
  trace.close();
  trace.stop = 1;

  // Loss per round of each pseudo-channel, and the noise
  for (int pc = 0; pc < 2; pc++) begin
    real    off_mean = 0.0;
    real    on_mean = 0.0;
    real    seen_mean = 0.0;
    real    counted;
    real    loss;
    real    noise_off;
    real    noise_on;
    real    share;
    longint off_low = off_beats[pc][0];
    longint off_high = off_beats[pc][0];
    longint on_low = on_beats[pc][0];
    longint on_high = on_beats[pc][0];
    for (int i = 0; i < pairs; i++) begin
      off_mean  += real'(off_beats[pc][i]) / real'(pairs);
      on_mean   += real'(on_beats[pc][i]) / real'(pairs);
      seen_mean += phy_rounds[pc][i] / real'(pairs);
      if (off_beats[pc][i] < off_low) off_low = off_beats[pc][i];
      if (off_beats[pc][i] > off_high) off_high = off_beats[pc][i];
      if (on_beats[pc][i] < on_low) on_low = on_beats[pc][i];
      if (on_beats[pc][i] > on_high) on_high = on_beats[pc][i];
    end
    counted   = (seen_mean < rounds) ? seen_mean : rounds;
    loss      = (off_mean - on_mean) / counted;
    noise_off = real'(off_high - off_low) / counted;
    noise_on  = real'(on_high - on_low) / counted;
    share     = loss / real'(TRAIN_DRIFT_PERIOD);
    $display("%s PC%0d: %.1f data cycles per round (%.3f%% at DRIFT_PERIOD %0d) over %.2f rounds per window, %.2f from the period (%.1f data cycles per round) and %.2f at the PHY, %.4f R beats per cycle off and %.4f on at DRIFT_PERIOD %0d, noise %.1f data cycles per round between windows off and %.1f between windows on, limit %.0f, charge %.0f",
             label, pc, loss, 100.0 * share, TRAIN_DRIFT_PERIOD, counted, rounds, (off_mean - on_mean) / rounds,
             seen_mean, off_mean / real'(window), on_mean / real'(window), period, noise_off, noise_on,
             TRAIN_SHARE_MAX * TRAIN_DRIFT_PERIOD, ROUND_CHARGE);
    if (off_mean < 0.9 * real'(window)) begin
      env.error($sformatf("%s PC%0d: %.4f R beats per cycle with the tracker off, below 0.9, so the streams do not hold the data bus and the loss is not measured",
                          label, pc, off_mean / real'(window)));
    end
    if (share > TRAIN_SHARE_MAX) begin
      env.error($sformatf("%s PC%0d: a round takes %.1f data cycles, %.3f%% of DRIFT_PERIOD %0d, above %.0f%%", label,
                          pc, loss, 100.0 * share, TRAIN_DRIFT_PERIOD, 100.0 * TRAIN_SHARE_MAX));
    end
    if (loss > ROUND_CHARGE) begin
      env.error($sformatf("%s PC%0d: a round takes %.1f data cycles, above its charge of %.0f", label, pc, loss,
                          ROUND_CHARGE));
    end
    if (env.phy[pc].client_errors() != 0) begin
      env.error($sformatf("%s PC%0d: %0d client data errors, first at %s", label, pc, env.phy[pc].client_errors(),
                          env.phy[pc].first_client_error));
    end
  end
  trace.report();
  for (int p = 0; p < 4; p++) expect_at_least(env, $sformatf("port %0d bursts read", p), 1, walks[p].bursts);
endtask
