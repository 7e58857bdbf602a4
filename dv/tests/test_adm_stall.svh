// =============================================================================
// test_adm_stall.svh : row shares and training beside a stalled R channel
// =============================================================================

// =============================================================================
// rready_stall_rows
// =============================================================================
// Port 3 streams RD_row with RREADY held low while ports 0 to 2 stream RD_row
// over both pseudo-channels at weights 8, 4 and 2, each kept backlogged on
// AR. Over every 100,000-cycle window of the stall the three streaming ports
// must keep their target shares among themselves within 5%, which with port
// 0 capped at the half that its R channel carries are 0.500, 0.333 and
// 0.167, and the data bus must stay above the 90% row streaming target. train_start is then written with the stall still in
// place, and training must end within its stated time once the work that
// had started has drained. The drain is taken as the time to the first MRS
// on PC0, which opens the read gate step. Port 3 is then released and all its
// data must arrive, checked by the scoreboard.
task automatic test_adm_rready_stall_rows(cou_env env);
  localparam longint WARMUP    = 5000;
  localparam longint WINDOW    = 100000;
  localparam longint STEP      = 10000;
  localparam int     ROW_BASE  = 1400;
  localparam int     STALLED   = 3;
  int           weights[4] = '{8, 4, 2, 2};
  bit           in_set[4]  = '{1, 1, 1, 0};
  longint       share_cycles = 150000;
  row_stream    streams[$];
  ext_share_log log;
  row_snap      before_log;
  row_snap      after_log;
  row_delta     delta;
  real          worst_error;
  longint       stalled_start;
  longint       train_write;
  longint       first_mrs = -1;
  longint       train_cycles;
  longint       stalled_beats;
  bit           train_ok;
  bit           ok;
  void'($value$plusargs("SHARE_CYCLES=%d", share_cycles));
  test_begin(env, WARMUP + share_cycles + 4 * TRAIN_MAX_CYCLES + 100000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_mild_board(env);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    row_stream s = new(p, ROW_BASE + 4 * p);
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
    // More bursts than the 32 table entries and two AR buffer entries, so AR
    // always has a read waiting and the streaming ports stay backlogged
    s.depth = (p == STALLED) ? 16 : 40;
    s.preload(env);
    streams.push_back(s);
  end
  stalled_start = env.port[STALLED].r_beats;
  env.port[STALLED].r_ready_pct = 0;
  row_start_streams(env, streams);
  env.wait_cycles(WARMUP);

  // Shares and bus use while port 3 is stalled
  before_log = new(env);
  log = new(STEP);
  log.run(env, int'(share_cycles / STEP));
  after_log = new(env);
  delta = new(before_log, after_log);
  void'(adm_check_shares(env, "RREADY_STALL_ROWS", log, WINDOW, weights, in_set, worst_error));
  $display("RREADY_STALL_ROWS ports 0 to 2 at weights 8/4/2 with port 3 holding RREADY low: worst relative error against the target shares %.2f%% over %0d windows of %0d cycles, data bus %.2f%% busy over %0d cycles (target %.0f%%), %0d R beats on port 3",
           100.0 * worst_error, log.windows(int'(WINDOW / STEP)), WINDOW, 100.0 * delta.utilization(),
           delta.cycles, 100.0 * ROW_UTIL_TARGET, env.port[STALLED].r_beats - stalled_start);
  env.info(delta.text(0));
  env.info(delta.text(1));
  if (delta.utilization() < ROW_UTIL_TARGET) begin
    env.error($sformatf("data bus during the stall: expected at least %.0f%% busy, seen %.2f%%",
                        100.0 * ROW_UTIL_TARGET, 100.0 * delta.utilization()));
  end
  expect_eq(env, "R beats of the stalled port while RREADY is low", 0,
            env.port[STALLED].r_beats - stalled_start);
  if (env.port[STALLED].outstanding() == 0) env.error("port 3 has no read outstanding at train_start, so the stall holds nothing");

  // Training during the stall
  train_write = env.cycle;
  fork
    begin
      while (first_mrs < 0) begin
        @(negedge env.sys.clk);
        for (int p = 0; p < 2; p++) begin
          if (env.phy[0].vif.cmd_valid[p] === 1'b1 && env.phy[0].vif.cmd_kind[p] == CMD_MRS) first_mrs = env.cycle;
        end
      end
    end
  join_none
  train_run(env, 2 * TRAIN_MAX_CYCLES, train_ok, train_cycles);
  if (first_mrs < 0) env.error("training ended without an MRS on PC0");
  $display("RREADY_STALL_ROWS training during the stall: %0d cycles from the train_start write to the STATUS read that saw init_done, first MRS on PC0 after %0d cycles (drain), %0d cycles after it, bound %0d after the drain",
           train_cycles, first_mrs - train_write, train_cycles - (first_mrs - train_write), TRAIN_MAX_CYCLES);
  if (train_ok && first_mrs >= 0 && train_cycles - (first_mrs - train_write) > TRAIN_MAX_CYCLES + TRAIN_POLL_CYCLES) begin
    env.error($sformatf("training after the drain: expected at most %0d cycles, seen %0d", TRAIN_MAX_CYCLES,
                        train_cycles - (first_mrs - train_write)));
  end
  expect_eq(env, "R beats of the stalled port while RREADY is low, after training", 0,
            env.port[STALLED].r_beats - stalled_start);

  // Release and drain
  env.port[STALLED].r_ready_pct = 100;
  env.wait_cycles(2000);
  foreach (streams[i]) streams[i].stop = 1;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("streams not drained within 40000 cycles of port 3's release");
  stalled_beats = env.port[STALLED].r_beats - stalled_start;
  $display("RREADY_STALL_ROWS port 3 after its release: %0d R beats received against %0d requested",
           stalled_beats, streams[STALLED].beats);
  test_finish(env);
  expect_eq(env, "port 3 R beats received against read beats requested", streams[STALLED].beats, stalled_beats);
  expect_at_least(env, "R beats checked by the scoreboard",
                  streams[0].beats + streams[1].beats + streams[2].beats + streams[3].beats,
                  test_sb.beats_checked);
endtask
