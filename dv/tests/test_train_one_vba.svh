// =============================================================================
// test_train_one_vba.svh : reads and drift probes against a one-VBA row stream
// =============================================================================

// =============================================================================
// row_one_vba_stream
// =============================================================================
// After training, port 1 streams RD_row at a 64 KB stride, so every row is
// on VBA 7 of PC0, the VBA of the maintenance row that the drift tracker
// probes. Port 3 (weight 2) sends 64-byte reads to VBA 7 of PC0, one at a
// time. A column head that waits only because the row path owns its VBA
// holds the next row of that VBA, so every read must return its first R
// beat within 600 cycles of ARVALID, and the drift rounds of PC0 must keep
// probing every edge within 6 us while the eyes drift one tap per 10 us.
// Data is checked by the scoreboard, and the PHY model checks the tracking
// rules and the main taps.
task automatic test_row_one_vba_stream(cou_env env);
  localparam int     ROW_BASE = 500;
  localparam int     ROWS     = 8;
  localparam int     STREAMER = 1;
  localparam int     READER   = 3;
  localparam longint RUN      = 40000;
  int         weights[4] = '{8, 4, 2, 2};
  cou_axi_txn reads[$];
  test_flag   stop = new();
  longint     start;
  longint     worst = 0;
  int         over = 0;
  int         rows_sent = 0;
  bit         ok;
  longint     cycles;
  longint     bursts_before;
  longint     bursts;
  longint     span;
  test_begin(env, 1000000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);
  train_and_track(env, 2 * TRAIN_MAX_CYCLES, 2.0, ok, cycles);
  if (!ok) return;
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.1, 0.1);
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  for (int r = 0; r < ROWS + 4; r++) ext_preload_row(env, 0, 7, ROW_BASE + r);
  bursts_before = env.phy[0].tracking_bursts;

  // One-VBA row stream
  start = env.cycle;
  fork
    begin
      int k = 0;
      while (!stop.value) begin
        if (env.port[STREAMER].busy() < 8) begin
          env.port[STREAMER].submit(row_read(6'(k % 4), block_address(0, 7, 0, ROW_BASE + k % ROWS, 0)));
          k++;
          rows_sent++;
        end
        env.wait_cycles(1);
      end
    end
  join_none
  env.wait_cycles(2000);

  // 64-byte reads of port 3 to the same VBA, one at a time
  while (env.cycle - start < RUN) begin
    cou_axi_txn t = new_read(6'(reads.size() % 8),
                             block_address(0, 7, $urandom_range(1), ROW_BASE + ROWS + $urandom_range(3),
                                           $urandom_range(31)), 0);
    env.port[READER].submit(t);
    ext_wait_done(env, t, 20000, ok);
    if (!ok) begin
      env.error($sformatf("64-byte read %0d of port 3 to VBA 7 not done within 20000 cycles of the row stream",
                          reads.size()));
      break;
    end
    reads.push_back(t);
    if (row_read_wait(t) > worst) worst = row_read_wait(t);
    if (row_read_wait(t) > ROW_READ_BOUND) begin
      over++;
      if (over <= 10) begin
        env.error($sformatf("64-byte read of 0x%08h on port 3 beside the VBA 7 row stream: expected its R beat within %0d cycles of ARVALID, seen %0d",
                            t.addr, ROW_READ_BOUND, row_read_wait(t)));
      end
    end
    env.wait_cycles(50 + $urandom_range(250));
  end
  stop.value = 1;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("bursts not done within 40000 cycles of the end of the row stream");
  bursts = env.phy[0].tracking_bursts - bursts_before;
  span   = env.cycle - start;
  for (int pc = 0; pc < 2; pc++) env.phy[pc].set_drift(0.0, 0.0);
  train_finish(env);
  train_check_tracking(env, "row_one_vba_stream", 0, 1);
  $display("ROW_ONE_VBA_STREAM port 1 RD_row on VBA 7 of PC0 at a 64 KB stride (%0d rows), port 3 64-byte reads to VBA 7: %0d reads, worst %0d cycles from ARVALID to the R beat, %0d over %0d; %0d PC0 tracking bursts over %0d cycles",
           rows_sent, reads.size(), worst, over, ROW_READ_BOUND, bursts, span);
  expect_at_least(env, "PC0 tracking bursts during the row stream", TRAIN_ROUND_BURSTS * (span / TRAIN_DRIFT_PERIOD - 2),
                  bursts);
  expect_at_least(env, "64-byte reads of port 3", 50, reads.size());
  for (int pc = 0; pc < 2; pc++) begin
    expect_eq(env, $sformatf("pc %0d client data errors", pc), 0, env.phy[pc].client_errors());
  end
endtask
