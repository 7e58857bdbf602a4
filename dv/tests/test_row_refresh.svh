// =============================================================================
// test_row_refresh.svh : refresh beside row writes, at the cap and in reset
// =============================================================================

// Bound on a forced batch in cycles, from the first cycle it is forced to
// its second REFPB (interface specification, Refresh)
function automatic longint row_cap_bound(cou_env env);
  cou_dram_model d = env.dram[0];
  longint rcd = d.get_timing("T_RCDRD");
  longint sum;
  if (d.get_timing("T_RCDWR") > rcd) rcd = d.get_timing("T_RCDWR");
  sum = d.get_timing("T_RRDS") + rcd + d.get_timing("WL") + 2 + d.get_timing("T_WR") +
        d.get_timing("T_RP") + d.get_timing("T_RREFD");
  return 128 + (sum + 1) / 2 + 16;
endfunction

// A batch is not forced, and its start is not bounded, so a WR_row counts as
// admitted before a batch only when its B came this many cycles before the
// batch's first REFPB
localparam int ROW_BATCH_MARGIN = 64;

// First REFPB of each batch of one VBA on a pseudo-channel in [first, last]
// cycles: a REFPB to either bank of the VBA more than tRFCpb after the last
function automatic void row_batches(cou_env env, bit pc, int vba, longint first, longint last,
                                    ref longint starts[$]);
  cou_cmd_monitor m      = env.dram[pc].mon;
  bit [3:0]       bank_a = cou_ref_model::vba_bank_a(3'(vba));
  longint         prev   = -1000000;
  longint         rfc    = env.dram[pc].get_timing("T_RFCPB");
  foreach (m.ref_time[i]) begin
    longint c = m.ref_time[i] / 2;
    if (m.ref_bank[i] != bank_a && m.ref_bank[i] != bank_a + 4) continue;
    if (c < first || c > last) continue;
    if (m.ref_time[i] - prev > rfc) starts.push_back(c);
    prev = m.ref_time[i];
  end
endfunction

// Recognised sequence of a row of a VBA, null if none
function automatic cou_row_seq row_find_seq(cou_env env, bit [29:0] base, bit write);
  cou_cmd_monitor m = env.dram[base[12]].mon;
  foreach (m.seqs[i]) begin
    if (m.seqs[i].vba == base[15:13] && m.seqs[i].row == base[29:16] && m.seqs[i].write == write) begin
      return m.seqs[i];
    end
  end
  return null;
endfunction

// =============================================================================
// row_wr_refresh_due
// =============================================================================
// Ports 0 and 1 send WR_row to random VBAs of PC0 at a moderate rate while
// refresh runs, so refresh batches become due on VBAs with row writes queued
// or running. A batch waits while its VBA has row work, so a WR_row whose B
// (sent at admission) came before the first REFPB of a batch of its VBA must
// have finished its sequence before that REFPB. The batch is not forced at
// this load (REF_FORCED is read back).
task automatic test_row_wr_refresh_due(cou_env env);
  localparam longint WINDOW   = 30000;
  localparam int     ROW_BASE = 1000;
  cou_axi_txn writes[$];
  longint     first;
  longint     last;
  int         batches = 0;
  int         met = 0;
  int         ordered = 0;
  bit [31:0]  forced;
  test_begin(env, WINDOW + 120000);
  wait_ready(env);
  reg_write(env, ROW_REG_REF_FORCED, 32'd0);

  first = env.cycle;
  for (int p = 0; p < 2; p++) begin
    automatic int q = p;
    fork
      while (env.cycle - first < WINDOW) begin
        cou_axi_txn t = row_write(6'($urandom_range(3)),
                                  block_address(0, $urandom_range(7), 0, ROW_BASE + writes.size(), 0));
        writes.push_back(t);
        env.port[q].submit(t);
        env.wait_cycles(120 + $urandom_range(120));
      end
    join_none
  end
  env.wait_cycles(WINDOW);
  row_settle(env, 1000);
  last = env.cycle;
  reg_read(env, ROW_REG_REF_FORCED, forced);

  // Order of every batch against the row writes of its VBA
  for (int vba = 0; vba < 8; vba++) begin
    longint starts[$];
    row_batches(env, 0, vba, first, last, starts);
    foreach (starts[k]) begin
      longint r = starts[k];
      batches++;
      foreach (writes[i]) begin
        cou_row_seq s;
        if (writes[i].addr[15:13] != vba || writes[i].abandoned) continue;
        s = row_find_seq(env, writes[i].addr, 1);
        if (s == null) continue;
        // Pending or running around the batch
        if (writes[i].accept_cycle < r && s.last_col / 2 > r - 200) met++;
        if (writes[i].done_cycle < r - ROW_BATCH_MARGIN && s.last_col / 2 >= r) begin
          env.error($sformatf("VBA %0d: batch at cycle %0d issued while WR_row 0x%08h (B at cycle %0d) had not finished, last column at cycle %0d",
                              vba, r, writes[i].addr, writes[i].done_cycle, s.last_col / 2));
        end else if (writes[i].done_cycle < r - ROW_BATCH_MARGIN && s.last_col / 2 > r - 200) begin
          ordered++;
        end
      end
    end
  end

  // Data of every row written, read back through the scoreboard
  foreach (writes[i]) env.port[2 + i % 2].submit(row_read(6'(i % 8), writes[i].addr));
  test_finish(env);
  $display("ROW_WR_REFRESH_DUE: %0d WR_row to PC0 over %0d cycles, %0d batches, %0d WR_row pending or running at a batch of its VBA, %0d of them admitted before the batch and finished first, REF_FORCED %0d",
           writes.size(), WINDOW, batches, met, ordered, forced);
  expect_at_least(env, "refresh batches on PC0 in the window", WINDOW / env.dram[0].get_timing("T_REFIPB") - 1,
                  batches);
  expect_at_least(env, "WR_row pending or running at a batch of its VBA", 1, met);
  expect_eq(env, "REF_FORCED at a moderate row write load", 0, forced);
  expect_eq(env, "R beats checked by the scoreboard", 64 * writes.size(), test_sb.beats_checked);
endtask

// =============================================================================
// refresh_cap_hits
// =============================================================================
// Four ports keep 64-byte reads queued to one open row of bank 2 of PC0
// (bank A of VBA 2), so its VBA is never idle and its batch waits. With
// REF_CTRL at a cap of 1 the batch is forced one interval after it became
// owed: the hits stop, the banks are precharged and both REFPB follow within
// the bound, and the reads go on. Batches become owed every T_REFIPB cycles
// in VBA order and start at once on an idle VBA, so the first REFPB of the
// batch of VBA 1 is at or after the tick that made it owed, and the batch of
// VBA 2 is forced no later than two intervals after that REFPB.
task automatic test_refresh_cap_hits(cou_env env);
  localparam longint WINDOW = 45000;
  localparam int     ROW    = 1200;
  localparam int     VBA    = 2;
  test_flag   stop = new();
  bit [3:0]   bank_a = cou_ref_model::vba_bank_a(3'(VBA));
  longint     starts[$];
  longint     previous[$];
  longint     first;
  longint     last;
  longint     worst = -1000000;
  longint     bound;
  longint     refipb;
  bit [31:0]  forced;
  int         measured = 0;
  test_begin(env, WINDOW + 100000);
  wait_ready(env);
  bound  = row_cap_bound(env);
  refipb = env.dram[0].get_timing("T_REFIPB");
  reg_write(env, ROW_REG_REF_CTRL, 32'd1);
  reg_write(env, ROW_REG_REF_FORCED, 32'd0);
  ext_preload_row(env, 0, VBA, ROW);

  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    fork
      while (!stop.value) begin
        while (env.port[q].busy() < 16) begin
          env.port[q].submit(new_read(6'($urandom_range(7)), block_address(0, VBA, 0, ROW, $urandom_range(31)), 0));
        end
        env.wait_cycles(1);
      end
    join_none
  end
  env.wait_cycles(1000);
  first = env.cycle;
  env.wait_cycles(WINDOW);
  last = env.cycle;
  stop.value = 1;
  test_finish(env);
  reg_read(env, ROW_REG_REF_FORCED, forced);

  // Each batch of the hot VBA against the batch of the VBA before it
  row_batches(env, 0, VBA, first, last, starts);
  row_batches(env, 0, VBA - 1, first - 3 * refipb, last, previous);
  foreach (starts[k]) begin
    longint prev = -1;
    longint second = row_ref_after(env, 0, bank_a + 4, starts[k]);
    foreach (previous[i]) if (previous[i] < starts[k]) prev = previous[i];
    if (prev < 0 || second < 0) continue;
    measured++;
    env.info($sformatf("batch of VBA %0d: REFPB at cycles %0d and %0d, batch of VBA %0d at cycle %0d, forced by cycle %0d",
                       VBA, starts[k], second, VBA - 1, prev, prev + 2 * refipb));
    if (second - (prev + 2 * refipb) > worst) worst = second - (prev + 2 * refipb);
  end
  $display("REFRESH_CAP_HITS: %0d forced batches of the hot VBA measured in %0d cycles with REF_CTRL cap 1, second REFPB at most %0d cycles after the batch was forced, bound %0d, REF_FORCED %0d, %0d R beats",
           measured, WINDOW, worst, bound, forced, test_sb.beats_checked);
  expect_at_least(env, "batches of the hot VBA measured", 1, measured);
  expect_at_least(env, "REF_FORCED", 1, forced);
  if (worst > bound) begin
    env.error($sformatf("forced batch: expected both REFPB within %0d cycles of forcing, seen %0d", bound, worst));
  end
endtask

// =============================================================================
// refresh_core_reset
// =============================================================================
// A core reset right after a REFPB, with traffic. The recovery must keep
// tRFCpb of that bank (the device model checks every command against it),
// issue PREA, and refresh every VBA of both pseudo-channels before client
// admission reopens. A read presented in the first cycle after the reset is
// served after that.
task automatic test_refresh_core_reset(cou_env env);
  localparam int ROUNDS           = 2;
  localparam int SLVERR_READS_MAX = 4;
  ext_cmd_log  log;
  test_traffic gen;
  test_begin(env, 400000);
  log = new(env);
  log.record = 0;
  fork
    log.run();
  join_none
  wait_ready(env);
  gen = new(8);

  for (int round = 0; round < ROUNDS; round++) begin
    bit         pc = 1'(round % 2);
    longint     ref_cycle;
    int         ref_bank;
    longint     release_cycle;
    longint     sweep_done[2];
    longint     first_client = -1;
    bit [15:0]  swept[2];
    cou_axi_txn early;
    bit [31:0]  status;
    longint     ready_cycle = -1;
    bit         ok;
    bit         slverr;
    int         slverr_reads;

    // Traffic, then the reset on the next REFPB of the pseudo-channel
    for (int p = 0; p < 4; p++) for (int i = 0; i < 6; i++) env.port[p].submit(gen.next());
    row_wait_refpb(env, pc, 20000, ref_cycle, ref_bank);
    if (ref_cycle < 0) begin
      env.error($sformatf("round %0d: no REFPB on PC%0d within 20000 cycles", round, pc));
      break;
    end
    log.cmds.delete();
    log.record = 1;
    env.core_reset(4);
    release_cycle = env.cycle;
    early = new_read(6'd9, gen.base_block(), 0);
    env.port[round % 4].submit(early);
    env.info($sformatf("round %0d: REFPB bank %0d of PC%0d at cycle %0d, core reset released at cycle %0d",
                       round, ref_bank, pc, ref_cycle, release_cycle));

    // STATUS.ready. A read that starts before the bridge has seen the core
    // running again completes with PSLVERR, so those are counted, not failed.
    slverr_reads = 0;
    for (int i = 0; i < 200 && ready_cycle < 0; i++) begin
      env.apb.read(cou_ref_model::REG_STATUS, status, slverr);
      if (slverr) begin
        slverr_reads++;
        if (slverr_reads > SLVERR_READS_MAX) env.error($sformatf("round %0d: STATUS read %0d completes with PSLVERR", round, i));
      end else if (status[1]) begin
        ready_cycle = env.cycle;
      end
    end
    ext_wait_done(env, early, 5000, ok);
    if (!ok) env.error($sformatf("round %0d: read presented in the first cycle after the reset not served", round));
    env.wait_cycles(200);
    log.record = 0;

    // Every bank refreshed after the PREA and before the first client command
    for (int q = 0; q < 2; q++) begin
      swept[q] = '0;
      sweep_done[q] = -1;
    end
    foreach (log.cmds[i]) begin
      ext_cmd c = log.cmds[i];
      if (c.cycle < release_cycle) continue;
      if (c.kind == CMD_REFPB && swept[c.pc] != 16'hFFFF) begin
        swept[c.pc][c.bank] = 1'b1;
        if (swept[c.pc] == 16'hFFFF) sweep_done[c.pc] = c.cycle;
      end
      if (first_client < 0 && c.kind inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_MRS}) begin
        first_client = c.cycle;
      end
    end
    env.info($sformatf("round %0d: sweep done at cycles %0d (PC0) and %0d (PC1), banks %016b %016b, first ACT or column at cycle %0d, STATUS.ready seen at cycle %0d",
                       round, sweep_done[0], sweep_done[1], swept[0], swept[1], first_client, ready_cycle));
    for (int q = 0; q < 2; q++) begin
      if (sweep_done[q] < 0) begin
        env.error($sformatf("round %0d: PC%0d banks refreshed after the reset before the first client command: expected all 16, seen %016b",
                            round, q, swept[q]));
      end else if (first_client >= 0 && first_client <= sweep_done[q]) begin
        env.error($sformatf("round %0d: client command at cycle %0d before the refresh of every bank of PC%0d ended at cycle %0d",
                            round, first_client, q, sweep_done[q]));
      end
    end
    if (ready_cycle < 0) env.error($sformatf("round %0d: STATUS.ready not seen after the reset", round));
    test_finish(env);
  end
  $display("REFRESH_CORE_RESET: %0d core resets right after a REFPB, recovery checked against tRFCpb by the device model, every bank refreshed before admission",
           ROUNDS);
endtask
