// =============================================================================
// test_adm_bypass.svh : 64-byte reads and writes beside unstarted row reads
// =============================================================================

// =============================================================================
// row_then_col_read
// =============================================================================
// Ports 0 and 1 (weights 8 and 4) stream RD_row over both pseudo-channels.
// Port 2 (weight 2) repeatedly issues a RD_row X to PC0 and right after it a
// 64-byte read Z to PC0, first with Z of another ID than X and then of the
// same ID. Z may reserve ahead of X when its ID has no older unstarted read,
// and a Z behind X of its own ID promotes X, so every Z must return its first
// R beat within 600 cycles of ARVALID. With the same ID, Z's beat must follow
// X's last beat. Data is checked by the scoreboard.
task automatic test_adm_row_then_col_read(cou_env env);
  localparam int ROW_BASE = 1600;
  localparam int ROUNDS   = 16;
  localparam int PROBE    = 2;
  int            weights[4] = '{8, 4, 2, 1};
  row_stream     streams[$];
  cou_axi_txn    reads[$];
  longint        worst[2] = '{0, 0};
  int            over[2] = '{0, 0};
  int            order_errors = 0;
  bit            ok;
  test_begin(env, 400000);
  wait_ready(env);
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  for (int p = 0; p < 2; p++) begin
    row_stream s = new(p, ROW_BASE + 4 * p);
    s.depth = 12;
    s.preload(env);
    streams.push_back(s);
  end
  for (int r = 0; r < 4; r++) begin
    for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 0, vba, ROW_BASE + 20 + r);
  end
  row_start_streams(env, streams);
  env.wait_cycles(3000);

  for (int same = 0; same < 2; same++) begin
    for (int k = 0; k < ROUNDS; k++) begin
      int         vba_x = $urandom_range(7);
      int         vba_z = $urandom_range(7);
      bit [5:0]   id_x  = 6'(2 * k % 8);
      bit [5:0]   id_z  = same ? id_x : 6'(2 * k % 8 + 1);
      cou_axi_txn x     = row_read(id_x, block_address(0, vba_x, 0, ROW_BASE + 20 + k % 4, 0));
      cou_axi_txn z     = new_read(id_z, block_address(0, vba_z, $urandom_range(1), ROW_BASE + 20 + (k + 1) % 4,
                                                       $urandom_range(31)), 0);
      longint     wait_z;
      env.port[PROBE].submit(x);
      env.port[PROBE].submit(z);
      ext_wait_done(env, z, 20000, ok);
      if (!ok) begin
        env.error($sformatf("64-byte read Z (%s ID) of round %0d not done within 20000 cycles", same ? "same" : "other",
                            k));
        break;
      end
      ext_wait_done(env, x, 20000, ok);
      if (!ok) begin
        env.error($sformatf("RD_row X of round %0d not done within 20000 cycles", k));
        break;
      end
      wait_z = row_read_wait(z);
      if (wait_z > worst[same]) worst[same] = wait_z;
      if (wait_z > ROW_READ_BOUND) begin
        over[same]++;
        env.error($sformatf("round %0d, Z of the %s ID as X: 64-byte read of VBA %0d expected its R beat within %0d cycles of ARVALID, seen %0d (X on VBA %0d, X's last beat %0d cycles after Z's ARVALID)",
                            k, same ? "same" : "other", vba_z, ROW_READ_BOUND, wait_z, vba_x,
                            x.done_cycle - z.present_cycle));
      end
      if (same && z.done_cycle <= x.done_cycle) begin
        order_errors++;
        env.error($sformatf("round %0d: Z of the same ID returned at cycle %0d, before X's last beat at %0d",
                            k, z.done_cycle, x.done_cycle));
      end
      reads.push_back(z);
      env.wait_cycles(100 + $urandom_range(400));
    end
  end
  foreach (streams[i]) streams[i].stop = 1;
  test_finish(env);
  $display("ROW_THEN_COL_READ port 2 (weight 2) RD_row then 64-byte read on PC0 beside row streams of ports 0 and 1 at weights 8 and 4: Z of another ID worst %0d cycles (%0d over %0d), Z of the same ID worst %0d cycles (%0d over), %0d same-ID order errors, %0d rounds each",
           worst[0], over[0], ROW_READ_BOUND, worst[1], over[1], order_errors, ROUNDS);
  expect_at_least(env, "R beats checked by the scoreboard", 2 * ROUNDS * 65, test_sb.beats_checked);
endtask

// =============================================================================
// rready_stall_others
// =============================================================================
// Port 3 holds RREADY low and issues three RD_row to one VBA of PC0. The
// first two start and fill its return space, and the third (block K) cannot
// start. Ports 0 and 2 stream RD_row at weights 8 and 2. Once the third row
// has waited past ROW_AGE, port 1 sends a 64-byte read to the stalled row's
// VBA, which must return within 600 cycles, then a WR_row to block K and a
// 64-byte write into it, which must both be answered. train_start is written
// with the stall in place and training must finish within its bound after
// the drain. Port 3 is then released, and the stalled row must return the
// new contents of K, because it is chosen after those writes.
task automatic test_adm_rready_stall_others(cou_env env);
  localparam int     ROW_BASE   = 1700;
  localparam int     STALLED    = 3;
  localparam int     PROBE      = 1;
  localparam int     VBA        = 4;
  localparam longint WRITE_WAIT = 2000;
  int            weights[4] = '{8, 4, 2, 2};
  row_stream     streams[$];
  cou_axi_txn    stalled[$];
  cou_axi_txn    probe_read;
  cou_axi_txn    row_wr;
  cou_axi_txn    col_wr;
  bit [29:0]     block_k;
  longint        stall_start;
  longint        train_write;
  longint        first_mrs = -1;
  longint        train_cycles;
  longint        read_wait;
  int            col_offset;
  int            mismatches = 0;
  bit            train_ok;
  bit            ok;
  test_begin(env, 8 * TRAIN_MAX_CYCLES);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_mild_board(env);
  wait_ready(env);
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  for (int p = 0; p < 3; p += 2) begin
    row_stream s = new(p, ROW_BASE + 4 * p);
    s.depth = 12;
    s.preload(env);
    streams.push_back(s);
  end
  for (int r = 0; r < 4; r++) ext_preload_row(env, 0, VBA, ROW_BASE + 20 + r);

  // Port 3's three rows with RREADY low
  env.port[STALLED].r_ready_pct = 0;
  block_k = block_address(0, VBA, 0, ROW_BASE + 22, 0);
  for (int i = 0; i < 3; i++) begin
    cou_axi_txn t = row_read(6'(i), block_address(0, VBA, 0, ROW_BASE + 20 + i, 0));
    stalled.push_back(t);
    env.port[STALLED].submit(t);
  end
  row_start_streams(env, streams);
  stall_start = env.cycle;
  env.wait_cycles(3000);
  expect_eq(env, "R beats of port 3 while RREADY is low", 0, env.port[STALLED].r_beats);

  // Another port's 64-byte read to the stalled row's VBA
  probe_read = new_read(6'd5, block_address(0, VBA, 1, ROW_BASE + 23, 7), 0);
  env.port[PROBE].submit(probe_read);
  ext_wait_done(env, probe_read, 20000, ok);
  read_wait = ok ? row_read_wait(probe_read) : -1;
  if (!ok) env.error("port 1's 64-byte read to the stalled row's VBA not done within 20000 cycles");
  else if (read_wait > ROW_READ_BOUND) begin
    env.error($sformatf("port 1's 64-byte read to VBA %0d beside port 3's stalled row: expected its R beat within %0d cycles of ARVALID, seen %0d",
                        VBA, ROW_READ_BOUND, read_wait));
  end

  // Another port's WR_row to block K, then a 64-byte write into it
  col_offset = 64 * (3 + $urandom_range(60));
  row_wr = row_write(6'd6, block_k);
  col_wr = new_write(6'd6, block_k + 30'(col_offset), 0);
  env.port[PROBE].submit(row_wr);
  env.port[PROBE].submit(col_wr);
  ext_wait_done(env, row_wr, WRITE_WAIT, ok);
  if (!ok) env.error($sformatf("port 1's WR_row to the stalled row's block not answered within %0d cycles", WRITE_WAIT));
  ext_wait_done(env, col_wr, WRITE_WAIT, ok);
  if (!ok) env.error($sformatf("port 1's 64-byte write to the stalled row's block not answered within %0d cycles",
                               WRITE_WAIT));
  $display("RREADY_STALL_OTHERS port 1 beside port 3's stalled RD_row on VBA %0d: 64-byte read %0d cycles from ARVALID to its R beat (bound %0d), WR_row B %0d cycles and 64-byte write B %0d cycles after their AWVALID",
           VBA, read_wait, ROW_READ_BOUND, row_wr.done ? row_wr.done_cycle - row_wr.present_cycle : -1,
           col_wr.done ? col_wr.done_cycle - col_wr.present_cycle : -1);
  expect_eq(env, "R beats of port 3 while RREADY is low, before training", 0, env.port[STALLED].r_beats);

  // Training during the stall
  foreach (streams[i]) streams[i].stop = 1;
  train_write = env.cycle;
  fork
    begin
      while (first_mrs < 0) begin
        @(negedge env.sys.clk);
        for (int ph = 0; ph < 2; ph++) begin
          if (env.phy[0].vif.cmd_valid[ph] === 1'b1 && env.phy[0].vif.cmd_kind[ph] == CMD_MRS) first_mrs = env.cycle;
        end
      end
    end
  join_none
  train_run(env, 2 * TRAIN_MAX_CYCLES, train_ok, train_cycles);
  if (first_mrs < 0) env.error("training ended without an MRS on PC0");
  $display("RREADY_STALL_OTHERS training during the stall: %0d cycles from the train_start write to the STATUS read that saw init_done, drain to the first MRS on PC0 %0d cycles, bound %0d after the drain",
           train_cycles, first_mrs - train_write, TRAIN_MAX_CYCLES);
  if (train_ok && first_mrs >= 0 && train_cycles - (first_mrs - train_write) > TRAIN_MAX_CYCLES + TRAIN_POLL_CYCLES) begin
    env.error($sformatf("training after the drain: expected at most %0d cycles, seen %0d", TRAIN_MAX_CYCLES,
                        train_cycles - (first_mrs - train_write)));
  end
  expect_eq(env, "R beats of port 3 while RREADY is low, after training", 0, env.port[STALLED].r_beats);

  // Release, and the stalled row against the new contents of block K
  env.port[STALLED].r_ready_pct = 100;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("port 3's rows not done within 40000 cycles of its release");
  if (stalled[2].done && stalled[2].rdata.size() == 64) begin
    for (int b = 0; b < 64; b++) begin
      bit [511:0] expected = (64 * b == col_offset) ? col_wr.data[0] : row_wr.data[b];
      if (stalled[2].rdata[b] != expected) begin
        if (mismatches < 4) begin
          env.error($sformatf("stalled RD_row of block 0x%08h beat %0d: expected the new contents %s, seen %h",
                              block_k, b, (64 * b == col_offset) ? "of the 64-byte write" : "of the WR_row",
                              stalled[2].rdata[b]));
        end
        mismatches++;
      end
    end
  end else begin
    env.error("port 3's stalled RD_row of block K did not return 64 beats");
  end
  $display("RREADY_STALL_OTHERS stalled RD_row of block K after release: %0d of 64 beats differ from the new contents",
           mismatches);
  test_finish(env);
endtask
