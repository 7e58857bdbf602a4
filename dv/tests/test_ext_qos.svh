// =============================================================================
// test_ext_qos.svh : weighted shares and live reweighting
// =============================================================================

// Share of R beats per port in one window
function automatic void ext_shares(longint beats[4], output real share[4], output longint total);
  total = 0;
  for (int p = 0; p < 4; p++) total += beats[p];
  for (int p = 0; p < 4; p++) share[p] = (total == 0) ? 0.0 : real'(beats[p]) / real'(total);
endfunction

task automatic ext_start_streams(cou_env env, ext_stream streams[4]);
  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    fork
      streams[q].run(env);
    join_none
  end
endtask

task automatic ext_stop_streams(cou_env env, ext_stream streams[4]);
  bit ok;
  for (int p = 0; p < 4; p++) streams[p].stop = 1;
  ext_wait_idle(env, 20000, ok);
  if (!ok) env.error("streams not drained within 20000 cycles of their stop");
endtask

// =============================================================================
// shares_8422
// =============================================================================
task automatic test_ext_shares_8422(cou_env env);
  localparam longint WARMUP    = 5000;
  localparam longint WINDOW    = 100000;
  localparam int     WINDOWS   = 2;
  localparam longint STEP      = 10000;
  int           weights[4] = '{8, 4, 2, 2};
  ext_stream    streams[4];
  ext_share_log log;
  longint       all_beats = 0;
  bit [31:0]    reserve;
  test_begin(env, WARMUP + WINDOWS * WINDOW + 60000);
  wait_ready(env);

  // Diagnostic only: +EXT_RESERVE=<value> programs every QOS_RESERVE register
  if ($value$plusargs("EXT_RESERVE=%h", reserve)) begin
    for (int r = 0; r < 5; r++) reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * r), reserve);
    env.info($sformatf("diagnostic run: every QOS_RESERVE set to 0x%04h", reserve));
  end
  for (int p = 0; p < 4; p++) begin
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
    reg_expect(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p],
               $sformatf("QOS_WEIGHT%0d read back", p));
    streams[p] = new(p);
    streams[p].row_base = 100 + 2 * p;
    streams[p].preload(env);
  end
  env.info("shares: every port keeps 40 INCR reads of 8 x 64 bytes queued (32 outstanding, IDs 0-7), balanced over both pseudo-channels, over 8 VBAs and 2 rows per port");
  env.info("shares: a share is the port's R beats over all R beats in the window, checked over every 100,000-cycle window that starts on a 10,000-cycle step. Within 5% is read as a relative error of at most 5% of the weight share (0.125 +/- 0.00625)");

  ext_start_streams(env, streams);
  env.wait_cycles(WARMUP);

  log = new(STEP);
  log.run(env, int'(WINDOWS * WINDOW / STEP));
  void'(ext_check_shares(env, "SHARES_8422", log, WINDOW, weights, all_beats));
  for (int p = 0; p < 4; p++) begin
    env.info($sformatf("port %0d: mean read latency %0d cycles from AR to RLAST", p,
                       streams[p].mean_latency()));
  end
  $display("SHARES_8422 bandwidth: %.3f R beats per cycle over %0d cycles, %.1f%% of the peak of 2",
           real'(all_beats) / real'(WINDOWS * WINDOW), WINDOWS * WINDOW,
           50.0 * real'(all_beats) / real'(WINDOWS * WINDOW));

  ext_stop_streams(env, streams);
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard", all_beats, test_sb.beats_checked);
endtask

// =============================================================================
// weight_rewrite
// =============================================================================
task automatic test_ext_weight_rewrite(cou_env env);
  localparam longint    WARMUP = 3000;
  localparam longint    WINDOW = 20000;
  localparam bit [11:0] RD_BEATS2 = cou_ref_model::REG_PORT_COUNTERS + 12'h40;
  ext_stream streams[4];
  longint    beats[4];
  real       earlier[4];
  real       later[4];
  longint    total;
  longint    start_beats[4];
  int        queued_before;
  int        queued_after;
  bit [31:0] counter;
  test_begin(env, WARMUP + 2 * WINDOW + 60000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), 32'd1);
    streams[p] = new(p);
    streams[p].row_base = 100 + 2 * p;
    streams[p].preload(env);
  end
  streams[2].write_pct = 15;
  reg_write(env, RD_BEATS2, 32'd0);
  for (int p = 0; p < 4; p++) start_beats[p] = env.port[p].r_beats;

  ext_start_streams(env, streams);
  env.wait_cycles(WARMUP);
  ext_window(env, WINDOW, beats);
  ext_shares(beats, earlier, total);
  $display("SHARES weights 1/1/1/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %0d R beats, %.3f beats per cycle",
           WINDOW, earlier[0], earlier[1], earlier[2], earlier[3], total, real'(total) / real'(WINDOW));

  // Rewrite with port 2 holding queued requests
  queued_before = env.port[2].outstanding();
  reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'h8, 32'd8);
  queued_after = env.port[2].outstanding();
  env.info($sformatf("QOS_WEIGHT2 rewritten to 8 with %0d port 2 bursts outstanding before the APB write and %0d after",
                     queued_before, queued_after));
  if (queued_before == 0 || queued_after == 0) begin
    env.error($sformatf("port 2 bursts outstanding across the weight rewrite: expected nonzero, seen %0d before and %0d after",
                        queued_before, queued_after));
  end

  ext_window(env, WINDOW, beats);
  ext_shares(beats, later, total);
  $display("SHARES weights 1/1/8/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %0d R beats, %.3f beats per cycle",
           WINDOW, later[0], later[1], later[2], later[3], total, real'(total) / real'(WINDOW));
  env.info($sformatf("port 2 share: %.4f at weight 1 (weight share 0.2500), %.4f at weight 8 (weight share %.4f)",
                     earlier[2], later[2], 8.0 / 11.0));
  if (!(later[2] > earlier[2])) begin
    env.error($sformatf("port 2 share after its weight rose from 1 to 8: expected above %.4f, seen %.4f",
                        earlier[2], later[2]));
  end

  // Nothing lost or duplicated
  ext_stop_streams(env, streams);
  test_finish(env);
  for (int p = 0; p < 4; p++) begin
    expect_eq(env, $sformatf("port %0d R beats received against read beats requested", p),
              streams[p].beats, env.port[p].r_beats - start_beats[p]);
  end
  reg_read(env, RD_BEATS2, counter);
  expect_eq(env, "PORT_RD_BEATS2 against the R beats port 2 received", env.port[2].r_beats - start_beats[2],
            counter);
endtask

// =============================================================================
// weight_rewrite_zero
// =============================================================================
// Four ports stream reads at weights 1/1/1/1, and QOS_WEIGHT2 is then
// written to 0 while port 2 has requests queued. Port 2 becomes a background
// requester, admitted only when no weighted requester is eligible or by the
// age cap, so its share over the next window must fall below the share it
// had at weight 1. Once ports 0, 1 and 3 stop, port 2 must be served again:
// it must receive R beats in the following window and its bursts must all
// complete, with every beat checked by the scoreboard.
task automatic test_ext_weight_rewrite_zero(cou_env env);
  localparam longint WARMUP = 3000;
  localparam longint WINDOW = 20000;
  localparam longint ALONE  = 5000;
  ext_stream streams[4];
  longint    beats[4];
  real       earlier[4];
  real       later[4];
  longint    total;
  longint    start_beats[4];
  longint    alone_beats;
  int        queued_before;
  int        queued_after;
  bit        ok;
  test_begin(env, WARMUP + 2 * WINDOW + ALONE + 80000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), 32'd1);
    streams[p] = new(p);
    streams[p].row_base = 100 + 2 * p;
    streams[p].preload(env);
  end
  for (int p = 0; p < 4; p++) start_beats[p] = env.port[p].r_beats;

  ext_start_streams(env, streams);
  env.wait_cycles(WARMUP);
  ext_window(env, WINDOW, beats);
  ext_shares(beats, earlier, total);
  $display("SHARES weights 1/1/1/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %0d R beats",
           WINDOW, earlier[0], earlier[1], earlier[2], earlier[3], total);

  // Rewrite to zero with port 2 holding queued requests
  queued_before = env.port[2].outstanding();
  reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'h8, 32'd0);
  queued_after = env.port[2].outstanding();
  env.info($sformatf("QOS_WEIGHT2 rewritten to 0 with %0d port 2 bursts outstanding before the APB write and %0d after",
                     queued_before, queued_after));
  if (queued_before == 0 || queued_after == 0) begin
    env.error($sformatf("port 2 bursts outstanding across the weight rewrite: expected nonzero, seen %0d before and %0d after",
                        queued_before, queued_after));
  end

  ext_window(env, WINDOW, beats);
  ext_shares(beats, later, total);
  $display("SHARES weights 1/1/0/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %0d R beats",
           WINDOW, later[0], later[1], later[2], later[3], total);
  if (!(later[2] < earlier[2])) begin
    env.error($sformatf("port 2 share after its weight fell from 1 to 0: expected below %.4f, seen %.4f",
                        earlier[2], later[2]));
  end

  // Port 2 alone: the background requester is served
  for (int p = 0; p < 4; p++) if (p != 2) streams[p].stop = 1;
  for (int p = 0; p < 4; p++) begin
    if (p == 2) continue;
    while (env.port[p].busy() != 0) env.wait_cycles(1);
  end
  alone_beats = env.port[2].r_beats;
  env.wait_cycles(ALONE);
  alone_beats = env.port[2].r_beats - alone_beats;
  $display("WEIGHT_REWRITE_ZERO port 2 alone at weight 0: %0d R beats in %0d cycles", alone_beats, ALONE);
  expect_at_least(env, "port 2 R beats at weight 0 with the weighted ports idle", 1, alone_beats);

  ext_stop_streams(env, streams);
  test_finish(env);
  for (int p = 0; p < 4; p++) begin
    expect_eq(env, $sformatf("port %0d R beats received against read beats requested", p),
              streams[p].beats, env.port[p].r_beats - start_beats[p]);
  end
endtask
