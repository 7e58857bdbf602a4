// =============================================================================
// test_row_adm.svh : return reservation and VBA ownership at admission
// =============================================================================

// Token age register (interface specification, Register map)
localparam bit [11:0] ADM_REG_ROW_AGE = 12'h16C;
localparam int        ADM_ROW_AGE     = 512;

// =============================================================================
// Helpers
// =============================================================================
// Two-beat read of consecutive blocks of one 4 KB block, so two pieces
function automatic cou_axi_txn adm_pair_read(bit [5:0] id, bit pc, int vba, int row);
  return new_read(id, block_address(pc, vba, 0, row, $urandom_range(30)), 1);
endfunction

// First cycle after a deadline with the burst still not done, or -1
task automatic adm_wait_all(cou_env env, cou_axi_txn bursts[$], longint limit, string what,
                            output bit ok);
  longint start = env.cycle;
  ok = 1'b1;
  foreach (bursts[i]) begin
    longint left = limit - (env.cycle - start);
    bit     done;
    ext_wait_done(env, bursts[i], (left < 1) ? 1 : left, done);
    if (!done) begin
      env.error($sformatf("%s: %s not done %0d cycles after the start of the round", what,
                          bursts[i].sprint(), limit));
      ok = 1'b0;
      return;
    end
  end
endtask

// =============================================================================
// row_adm_crossed
// =============================================================================
// Ports 0 and 1 each use one ARID. Port 0 reads X (two pieces) on PC1 VBA 1,
// then RD_row D1 and D2 on PC0 VBA 1 and Z on PC0 VBA 0. Port 1 mirrors it
// with Y on PC0 VBA 0, E1 and E2 on PC1 VBA 0 and Qr on PC1 VBA 1. Both
// masters hold RREADY low for the first part of each round, so the rows
// that have started fill the return space and Z and Qr cannot reserve.
// Port 2 (one ARID) alternates RD_row and two-piece reads on both
// pseudo-channels with the same RREADY stall. Every round must finish
// within ROUND_LIMIT cycles, with the data of every beat checked by the
// scoreboard and R in ID order.
task automatic test_row_adm_crossed(cou_env env);
  localparam int     ROUNDS      = 12;
  localparam longint ROUND_LIMIT = 12000;
  localparam int     ROW_BASE    = 1200;
  cou_axi_txn all[$];
  longint     worst = 0;
  longint     row_beats = 0;
  longint     col_beats = 0;
  bit         ok;
  test_begin(env, ROUNDS * ROUND_LIMIT + 60000);
  wait_ready(env);

  for (int pc = 0; pc < 2; pc++) begin
    for (int vba = 0; vba < 2; vba++) begin
      for (int r = 0; r < 4; r++) ext_preload_row(env, 1'(pc), vba, ROW_BASE + r);
    end
  end

  for (int round = 0; round < ROUNDS && env.errors() == 0; round++) begin
    cou_axi_txn batch[$];
    int         stall = (round % 3 == 2) ? 0 : 200 + $urandom_range(1500);
    longint     start;
    int         r0 = ROW_BASE + (round % 2) * 2;

    for (int p = 0; p < 3; p++) env.port[p].r_ready_pct = (stall != 0) ? 0 : 100;

    // Crossed pattern
    batch.push_back(adm_pair_read(6'd0, 1, 1, r0));
    batch.push_back(row_read(6'd0, block_address(0, 1, 0, r0, 0)));
    batch.push_back(row_read(6'd0, block_address(0, 1, 0, r0 + 1, 0)));
    batch.push_back(row_read(6'd0, block_address(0, 0, 0, r0, 0)));
    batch.push_back(adm_pair_read(6'd1, 0, 0, r0 + 1));
    batch.push_back(row_read(6'd1, block_address(1, 0, 0, r0, 0)));
    batch.push_back(row_read(6'd1, block_address(1, 0, 0, r0 + 1, 0)));
    batch.push_back(row_read(6'd1, block_address(1, 1, 0, r0 + 1, 0)));

    // Port 2 alternates rows and 64-byte reads on one ID
    for (int k = 0; k < 6; k++) begin
      bit pc  = 1'($urandom_range(1));
      int vba = $urandom_range(1);
      if (k % 2 == 0) batch.push_back(row_read(6'd2, block_address(pc, vba, 0, r0 + (k / 2) % 2, 0)));
      else batch.push_back(adm_pair_read(6'd2, pc, vba, r0 + 1));
    end

    start = env.cycle;
    foreach (batch[i]) begin
      int p = (i < 4) ? 0 : (i < 8) ? 1 : 2;
      env.port[p].submit(batch[i]);
      all.push_back(batch[i]);
      if (batch[i].num_beats() == 64) row_beats += 64;
      else col_beats += batch[i].num_beats();
    end
    env.wait_cycles(stall);
    for (int p = 0; p < 3; p++) env.port[p].r_ready_pct = 100;
    adm_wait_all(env, batch, ROUND_LIMIT, $sformatf("round %0d (RREADY low for %0d cycles)", round, stall),
                 ok);
    if (!ok) break;
    if (env.cycle - start > worst) worst = env.cycle - start;
  end

  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("bursts not drained within 40000 cycles");
  $display("ROW_ADM_CROSSED %0d rounds of the crossed pattern and one-ID alternation: worst round %0d cycles from the first submit to the last beat (limit %0d), %0d row beats and %0d column beats",
           ROUNDS, worst, ROUND_LIMIT, row_beats, col_beats);
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard", row_beats + col_beats, test_sb.beats_checked);
endtask

// =============================================================================
// Stalled port with a row that cannot reserve
// =============================================================================
// Port 1 holds RREADY low. It reads one 64-byte block and one RD_row of the
// target VBA of PC0, whose data fill 65 of its 128 PC0 slots, and then one
// more RD_row, which cannot reserve. With token set, its last row goes to
// another VBA and the target VBA's first two rows to a third, so the row
// that cannot reserve is the oldest of the pseudo-channel.
//
// row_adm_stall_vba: port 0 then reads a row of the target VBA. It must start
// within the row start bound of the interface specification (Latency
// bounds), counted from its admission, since port 0's space is free.
//
// row_adm_stall_token: once the stuck row has waited 2 x ROW_AGE, port 0
// reads a 64-byte block of the stuck row's VBA, which must have its R beat
// within 600 cycles of ARVALID.
task automatic test_row_adm_stall(cou_env env, bit token);
  localparam int     ROW_BASE     = 1300;
  localparam longint START_BOUND  = 21128;
  localparam longint STALL_LIMIT  = 30000;
  int         target = 2 + $urandom_range(3);
  int         other  = (target + 3) % 8;
  cou_axi_txn stalled[$];
  cou_axi_txn probe;
  cou_row_seq found[$];
  longint     act = -1;
  longint     wait_cycles;
  bit         ok;
  test_begin(env, 120000);
  wait_ready(env);
  reg_write(env, ADM_REG_ROW_AGE, ADM_ROW_AGE);
  for (int vba = 0; vba < 8; vba++) begin
    for (int r = 0; r < 4; r++) ext_preload_row(env, 0, vba, ROW_BASE + r);
  end

  // Port 1 stalls with a row that cannot reserve
  env.port[1].r_ready_pct = 0;
  if (token) begin
    stalled.push_back(row_read(6'd1, block_address(0, other, 0, ROW_BASE, 0)));
    stalled.push_back(row_read(6'd1, block_address(0, other, 0, ROW_BASE + 1, 0)));
    stalled.push_back(row_read(6'd1, block_address(0, target, 0, ROW_BASE + 2, 0)));
  end else begin
    stalled.push_back(new_read(6'd1, block_address(0, target, 1, ROW_BASE + 3, 5), 0));
    stalled.push_back(row_read(6'd1, block_address(0, target, 0, ROW_BASE, 0)));
    stalled.push_back(row_read(6'd1, block_address(0, target, 0, ROW_BASE + 1, 0)));
  end
  foreach (stalled[i]) env.port[1].submit(stalled[i]);
  env.wait_cycles(token ? 3 * ADM_ROW_AGE : 600);

  // Port 0 on the stuck row's VBA
  if (token) probe = new_read(6'd0, block_address(0, target, 1, ROW_BASE + 3, $urandom_range(31)), 0);
  else probe = row_read(6'd0, block_address(0, target, 0, ROW_BASE + 3, 0));
  env.port[0].submit(probe);
  ext_wait_done(env, probe, STALL_LIMIT, ok);
  if (!ok) begin
    env.error($sformatf("%s of port 0 to PC0 VBA %0d not done %0d cycles after ARVALID while port 1 holds RREADY low with a row it cannot reserve",
                        token ? "64-byte read" : "RD_row", target, STALL_LIMIT));
  end else if (token) begin
    wait_cycles = row_read_wait(probe);
    $display("ROW_ADM_STALL_TOKEN 64-byte read of PC0 VBA %0d beside a stalled port's row that cannot reserve: %0d cycles from ARVALID to the R beat, bound %0d",
             target, wait_cycles, ROW_READ_BOUND);
    if (wait_cycles > ROW_READ_BOUND)
      env.error($sformatf("64-byte read of PC0 VBA %0d: expected its R beat within %0d cycles of ARVALID, seen %0d",
                          target, ROW_READ_BOUND, wait_cycles));
  end else begin
    row_seqs_in(env, 0, 2 * probe.accept_cycle, 2 * probe.done_cycle, found);
    foreach (found[i]) begin
      if (found[i].vba == target && found[i].row == ROW_BASE + 3) act = found[i].act_a / 2;
    end
    if (act < 0) env.error("no RD_row sequence of port 0's row seen on the PHY");
    else begin
      $display("ROW_ADM_STALL_VBA RD_row of PC0 VBA %0d behind a stalled port's row that cannot reserve: ACT A %0d cycles after its AR handshake, bound %0d from admission",
               target, act - probe.accept_cycle, START_BOUND);
      if (act - probe.accept_cycle > START_BOUND)
        env.error($sformatf("RD_row of PC0 VBA %0d: expected its sequence to start within %0d cycles, seen %0d", target,
                            START_BOUND, act - probe.accept_cycle));
    end
  end

  // Release port 1, and everything completes with its data
  env.port[1].r_ready_pct = 100;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("bursts not drained within 40000 cycles of RREADY returning");
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard",
                  probe.num_beats() + stalled[0].num_beats() + 128, test_sb.beats_checked);
endtask

task automatic test_row_adm_stall_vba(cou_env env);
  test_row_adm_stall(env, 1'b0);
endtask

task automatic test_row_adm_stall_token(cou_env env);
  test_row_adm_stall(env, 1'b1);
endtask
