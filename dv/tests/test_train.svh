// =============================================================================
// test_train.svh : training outcome, resets and claims
// =============================================================================

// =============================================================================
// train_center
// =============================================================================
// Random skews and eyes, one training run, then every bit against its true
// center and the PHY state and result window against the specification's
// rules, and a short run of client traffic with the trained taps.
task automatic test_train_center(cou_env env);
  test_traffic gen;
  bit          ok;
  longint      cycles;
  test_begin(env, 400000);
  train_random_board(env);

  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  env.info($sformatf("train_center: training took %0d cycles (limit %0d)", cycles, TRAIN_MAX_CYCLES));
  if (!ok) return;
  if (cycles > TRAIN_MAX_CYCLES + TRAIN_POLL_CYCLES) begin
    env.error($sformatf("training took %0d cycles, more than %0d", cycles, TRAIN_MAX_CYCLES));
  end
  train_check_centers(env, "train_center");
  train_check_results(env);

  // Client traffic on the trained PHY
  for (int pc = 0; pc < 2; pc++) env.phy[pc].arm_tracking(env.cycle, 1.0);
  gen = new(16);
  drive_traffic(env, gen, 50, 4);
  train_finish(env);
  for (int pc = 0; pc < 2; pc++) begin
    if (env.phy[pc].client_errors() != 0) begin
      env.error($sformatf("pc %0d: %0d client data errors after training, first at %s", pc,
                          env.phy[pc].client_errors(), env.phy[pc].first_client_error));
    end
  end
endtask

// =============================================================================
// train_reset_traffic
// =============================================================================
// Train, run traffic, reset the core in mid-traffic, retrain with traffic
// waiting and check that it resumes. Then reset the core during a training
// run and train again. Data is checked by the scoreboard throughout.
task automatic test_train_reset_traffic(cou_env env);
  test_traffic gen;
  test_flag    stop = new();
  bit          ok;
  bit [31:0]   status;
  bit [31:0]   info;
  longint      cycles;
  longint      responses_before;
  int          abort_after;
  test_begin(env, 1500000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);

  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  if (!ok) return;
  train_check_centers(env, "first training");

  // Reset under traffic
  gen = new(16);
  stop.value = 0;
  fork
    train_traffic(env, gen, stop, 6);
  join_none
  env.wait_cycles(3000 + $urandom_range(2000));
  env.core_reset(2 + $urandom_range(10));
  wait_ready(env);
  train_status(env, status);
  if (status[TRAIN_STATUS_DONE] || status[TRAIN_STATUS_BUSY] || status[TRAIN_STATUS_ERROR]) begin
    env.error($sformatf("STATUS after a core reset: expected init_done, train_busy and train_error 0, seen 0x%08h",
                        status));
  end

  // Retraining with client traffic waiting
  train_run(env, 3 * TRAIN_MAX_CYCLES, ok, cycles);
  env.info($sformatf("retraining under traffic took %0d cycles", cycles));
  if (!ok) begin
    stop.value = 1;
    return;
  end
  train_check_centers(env, "retraining after the reset");
  responses_before = train_responses(env);
  env.wait_cycles(5000);
  env.info($sformatf("train_reset_traffic: %0d responses in the 5000 cycles after retraining",
                     train_responses(env) - responses_before));
  if (train_responses(env) == responses_before) env.error("no client responses in the 5000 cycles after retraining");
  stop.value = 1;
  test_finish(env);

  // Reset during training, then train again
  abort_after = 2000 + $urandom_range(60000);
  train_start(env);
  env.wait_cycles(abort_after);
  train_status(env, status);
  if (!status[TRAIN_STATUS_BUSY]) env.error($sformatf("train_busy clear %0d cycles into training", abort_after));
  env.core_reset(4);
  wait_ready(env);
  train_status(env, status);
  reg_read(env, TRAIN_REG_INFO, info);
  env.info($sformatf("core reset %0d cycles into training: STATUS 0x%08h, TRAIN_INFO 0x%08h", abort_after, status,
                     info));
  if (status[TRAIN_STATUS_DONE] || status[TRAIN_STATUS_BUSY] || status[TRAIN_STATUS_ERROR] || info != 0) begin
    env.error("training not abandoned by the core reset: expected init_done, train_busy, train_error and TRAIN_INFO 0");
  end
  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  if (!ok) return;
  train_check_centers(env, "train_reset_traffic, training after the abandoned run");

  // Traffic once more on the retrained PHY
  for (int pc = 0; pc < 2; pc++) env.phy[pc].arm_tracking(env.cycle, 1.0);
  gen = new(16);
  drive_traffic(env, gen, 40, 4);
  train_finish(env);
  for (int pc = 0; pc < 2; pc++) begin
    if (env.phy[pc].client_errors() != 0) begin
      env.error($sformatf("pc %0d: %0d client data errors after retraining, first at %s", pc,
                          env.phy[pc].client_errors(), env.phy[pc].first_client_error));
    end
  end
endtask

// =============================================================================
// train_claim_vba7
// =============================================================================
// Three ports keep column reads pending on bank 11 (VBA 7, bank A) of PC0,
// each to another row so that every one is a miss, and port 1 then reads
// a whole row of VBA 7 with the row hint. The row request waits on the
// pending columns and claims VBA 7. train_start is written while that holds,
// and training, whose accesses all go to bank 11, must still finish. The
// client reads run before training, so the board keeps the reset settings
// inside every eye.
task automatic test_train_claim_vba7(cou_env env);
  cou_axi_txn row_read;
  cou_axi_txn columns[$];
  bit         ok;
  longint     cycles;
  int         pending = 0;
  test_begin(env, 1000000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_mild_board(env);

  // Rows 20 to 82 of bank 11, every read a row miss
  for (int i = 0; i < 63; i++) begin
    int         p = (i % 3 == 0) ? 0 : (i % 3 == 1) ? 2 : 3;
    cou_axi_txn t = new_read(6'(i % 8), block_address(0, 7, 0, 20 + i, i % 32), 0);
    columns.push_back(t);
    env.port[p].submit(t);
  end
  env.wait_cycles(40);
  row_read = new_read(6'd9, block_address(0, 7, 0, 90, 0), 63, 6, 2'b01, 1'b1);
  env.port[1].submit(row_read);
  while (!row_read.accepted) env.wait_cycles(1);
  env.wait_cycles(20 + $urandom_range(60));

  foreach (columns[i]) if (!columns[i].done) pending++;
  env.info($sformatf("train_start with %0d of 63 column reads to bank 11 pending and the row read %s",
                     pending, row_read.done ? "done" : "pending"));
  if (row_read.done || pending == 0) begin
    env.error("the row read was not held behind pending columns at train_start, so no claim was set up");
  end

  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  env.info($sformatf("train_claim_vba7: training finished %0d cycles after train_start (limit with the queued reads %0d)",
                     cycles, 2 * TRAIN_MAX_CYCLES));
  if (!ok) return;
  train_check_centers(env, "train_claim_vba7");
  train_finish(env);
  if (!row_read.done || row_read.abandoned) env.error("the row read did not complete after training");
endtask

// =============================================================================
// train_claim_drift
// =============================================================================
// After a first training the drift tracker probes the maintenance row, which
// lies in VBA 7. Port 0 keeps RD_row requests to other rows of PC0 VBA 7
// queued, so a probe of PC0 waits as the maintenance head, held while the
// row path owns the VBA. train_start is written as soon as such a
// hold is seen, so the second training starts while the maintenance head is
// held. Training must drain the rows and the probe and finish within the
// limit of train_claim_vba7 with every bit at its true center, and every R
// beat of the rows is checked by the scoreboard.
class train_hold_watch;
  longint held_seen    = -1;
  longint held_trained = -1;
  bit     stop;

  task run(cou_env env);
    while (!stop) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      if (tb_top.dut.arb_req_valid[0][cou_pkg::MAINT_REQ] === 1'b1
          && tb_top.dut.u_qos.g_arb[0].u_arb.head_class[cou_pkg::MAINT_REQ]
             === cou_pkg::HEAD_OWNED) begin
        if (held_seen < 0) held_seen = env.cycle;
        if (tb_top.dut.train_busy === 1'b1 && held_trained < 0) held_trained = env.cycle;
      end
    end
  endtask
endclass

task automatic test_train_claim_drift(cou_env env);
  localparam int     ROW_BASE   = 300;
  localparam longint HOLD_LIMIT = 20 * TRAIN_DRIFT_PERIOD;
  localparam int     CLAIM_TRIES = 4;
  train_hold_watch watch = new();
  row_stream       rows;
  row_stream       streams[$];
  bit              ok;
  longint          cycles;
  longint          start;
  test_begin(env, 1200000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);
  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  if (!ok) return;
  train_check_centers(env, "train_claim_drift, first training");

  rows = new(0, ROW_BASE);
  rows.rows     = 4;
  rows.depth    = 4;
  rows.ids      = 4;
  rows.only_pc  = 0;
  rows.only_vba = 7;
  rows.preload(env);
  streams.push_back(rows);
  fork
    watch.run(env);
  join_none
  row_start_streams(env, streams);

  // Training once a probe is held by the rows. A hold lasts at most the rest
  // of the running sequence on VBA 7, which can end before train_start
  // lands, so training is started again on a later hold, up to CLAIM_TRIES
  // times, until one overlaps it.
  for (int attempt = 0; attempt < CLAIM_TRIES && watch.held_trained < 0; attempt++) begin
    watch.held_seen = -1;
    start = env.cycle;
    while (watch.held_seen < 0 && env.cycle - start < HOLD_LIMIT) env.wait_cycles(1);
    if (watch.held_seen < 0) begin
      env.error($sformatf("no PC0 maintenance head held by bank exclusion within %0d cycles of RD_row traffic on VBA 7",
                          HOLD_LIMIT));
      row_stop_streams(env, streams);
      watch.stop = 1;
      return;
    end
    train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
    env.info($sformatf("train_claim_drift: training %0d, maintenance head held from cycle %0d, train_start written at %0d, training finished %0d cycles later",
                       attempt + 2, watch.held_seen, env.cycle - cycles, cycles));
    if (!ok) break;
    train_check_centers(env, "train_claim_drift, later training");
  end
  row_stop_streams(env, streams);
  watch.stop = 1;
  if (!ok) return;
  $display("TRAIN_CLAIM_DRIFT maintenance head held at cycle %0d while training was active, training took %0d cycles (limit %0d), %0d row reads",
           watch.held_trained, cycles, 2 * TRAIN_MAX_CYCLES, rows.row_bursts);
  if (watch.held_trained < 0) env.error("the maintenance head was not held while training was active");
  train_check_centers(env, "train_claim_drift, last training");
  train_finish(env);
  for (int pc = 0; pc < 2; pc++) begin
    expect_eq(env, $sformatf("pc %0d client data errors", pc), 0, env.phy[pc].client_errors());
  end
endtask

// =============================================================================
// train_error
// =============================================================================
// One write bit of PC1 with its eye outside the tap range has no window in
// write deskew. Training must stop after step 3 of PC1 with the location in
// TRAIN_INFO, train_error and its interrupt, and init_done clear. A PHY_CTL
// write made meanwhile must be dropped and flagged. With the eye back in
// range, a new train_start clears the error and trains.
task automatic test_train_error(cou_env env);
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] irq;
  bit        ok;
  longint    cycles;
  int        bit_index = $urandom_range(71);
  real       saved;
  test_begin(env, 800000);
  train_random_board(env);
  saved = env.phy[1].wr_center[bit_index];
  env.phy[1].set_write_center(bit_index, 200.0);

  fork
    train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles, 1);
    begin
      env.wait_cycles(5000);
      train_phy_ctl(env, 0, PHYCTL_VREF, 0, 63);
    end
  join
  train_status(env, status);
  reg_read(env, TRAIN_REG_INFO, info);
  reg_read(env, cou_ref_model::REG_IRQ_STATUS, irq);
  env.info($sformatf("train_error: DQ %0d of pc 1 without a write window, STATUS 0x%08h TRAIN_INFO 0x%08h IRQ_STATUS 0x%08h after %0d cycles",
                     bit_index, status, info, irq, cycles));
  expect_eq(env, "STATUS.init_done", 0, status[TRAIN_STATUS_DONE]);
  expect_eq(env, "STATUS.train_busy", 0, status[TRAIN_STATUS_BUSY]);
  expect_eq(env, "STATUS.train_error", 1, status[TRAIN_STATUS_ERROR]);
  expect_eq(env, "IRQ_STATUS.train_error", 1, irq[2]);
  expect_eq(env, "TRAIN_INFO failing step", 3, info[2:0]);
  expect_eq(env, "TRAIN_INFO pseudo-channel", 1, info[3]);
  expect_eq(env, "TRAIN_INFO DQ bit", bit_index, info[10:4]);
  expect_eq(env, "TRAIN_INFO error", 1, info[16]);
  expect_eq(env, "TRAIN_INFO PHY_CTL write dropped", 1, info[17]);
  expect_eq(env, "TRAIN_INFO done", 1, info[18]);
  if (env.phy[0].vref == 63) env.error("the PHY_CTL write of Vref 63 during training reached the PHY");

  // Recovery by a new training run
  env.phy[1].set_write_center(bit_index, saved);
  reg_write(env, cou_ref_model::REG_IRQ_STATUS, 32'h4);
  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  if (!ok) return;
  reg_read(env, TRAIN_REG_INFO, info);
  expect_eq(env, "TRAIN_INFO after the second training", 32'h0004_0000, info);
  train_check_centers(env, "train_error, second training");
  train_finish(env);
endtask
