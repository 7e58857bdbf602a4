// =============================================================================
// test_row_refresh_batch.svh : WR_row meeting the refresh batch of its VBA
// =============================================================================

// =============================================================================
// row_wr_refresh_batch
// =============================================================================
// All four ports keep WR_row to one VBA of PC0 queued, so that VBA is never
// idle. Its batch becomes owed and waits, WR_row admitted meanwhile run
// first, and with REF_CTRL at a cap of 1 the batch is forced at the next
// interval tick. The VBA then closes to admission, the WR_row heads of the
// ports are held there while bank A is refreshed and bank B is still due,
// and they run after the second REFPB. Every written row is read back
// through the scoreboard, and the device model checks every interval.
//
// The cover conditions are sampled from the cover modules: a WR_row admitted
// while a bank of its VBA is owed refresh (c_wr_row_refresh_due) and a WR_row
// head held at a VBA closed by its batch (c_wr_row_held_in_batch).
class row_batch_watch;
  int     vba;
  longint due_admits;
  longint last_due = -1;
  longint held_cycles;
  bit     record;
endclass

task automatic row_batch_sample(cou_env env, row_batch_watch w);
  forever begin
    @(negedge env.sys.clk);
    if (!w.record || tb_top.dut.i_rst_n !== 1'b1) continue;
    if (tb_top.dut.g_pc[0].u_pc.u_cov_pc.adm_wr_row === 1'b1
        && (tb_top.dut.g_pc[0].u_pc.u_cov_pc.need_a === 1'b1
            || tb_top.dut.g_pc[0].u_pc.u_cov_pc.need_b === 1'b1)
        && int'(tb_top.dut.g_pc[0].u_pc.u_cov_pc.adm_vba) == w.vba) begin
      w.due_admits++;
      w.last_due = env.cycle;
    end
    if (tb_top.dut.u_cov_hbmc.held_wr_row[0] != '0) w.held_cycles++;
  end
endtask

// First REFPB of bank A and the REFPB of bank B of the first batch of a VBA
// on PC0 after a cycle, or -1
function automatic void row_batch_find(cou_env env, int vba, longint after, output longint ra,
                                       output longint rb);
  cou_cmd_monitor m      = env.dram[0].mon;
  bit [3:0]       bank_a = cou_ref_model::vba_bank_a(3'(vba));
  ra = -1;
  rb = -1;
  foreach (m.ref_time[i]) begin
    if (m.ref_time[i] / 2 < after) continue;
    if (ra < 0 && m.ref_bank[i] == bank_a) ra = m.ref_time[i] / 2;
    else if (ra >= 0 && m.ref_bank[i] == bank_a + 4) begin
      rb = m.ref_time[i] / 2;
      return;
    end
  end
endfunction

task automatic test_row_wr_refresh_batch(cou_env env);
  localparam int ROW_BASE = 2000;
  cou_axi_txn     writes[$];
  row_batch_watch watch = new();
  test_flag       stop = new();
  longint         start;
  longint         limit;
  longint         refi;
  longint         rfc;
  longint         ra;
  longint         rb;
  int             first_of[$];
  int             went_first = 0;
  int             due_first = 0;
  int             held = 0;
  int             after = 0;
  int             overlap = 0;
  int             next_row = 0;
  bit [31:0]      forced;
  bit [31:0]      postponed;
  test_begin(env, 200000);
  wait_ready(env);
  refi = env.dram[0].get_timing("T_REFIPB");
  rfc  = (env.dram[0].get_timing("T_RFCPB") + 1) / 2;
  reg_write(env, ROW_REG_REF_CTRL, 32'd1);
  reg_write(env, ROW_REG_REF_FORCED, 32'd0);
  reg_write(env, ROW_REG_REF_POSTPONED, 32'd0);

  // The VBA after the next batch in order, so the stream is in place before
  // its batch becomes owed
  watch.vba    = (env.dram[0].mon.ref_next_vba + 1) % 8;
  watch.record = 1;
  fork
    row_batch_sample(env, watch);
  join_none
  env.info($sformatf("WR_row streams to VBA %0d of PC0, REF_CTRL cap 1, T_REFIPB %0d", watch.vba, refi));

  start = env.cycle;
  limit = start + 4 * refi;
  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    fork
      while (!stop.value) begin
        if (env.port[q].busy() < 2) begin
          cou_axi_txn t = row_write(6'(q), block_address(0, watch.vba, 0, ROW_BASE + next_row, 0));
          next_row++;
          writes.push_back(t);
          env.port[q].submit(t);
        end
        env.wait_cycles(1);
      end
    join_none
  end

  // Until both REFPB of the VBA's batch and a settling time after them
  do begin
    env.wait_cycles(100);
    row_batch_find(env, watch.vba, start, ra, rb);
  end while (rb < 0 && env.cycle < limit);
  if (rb >= 0) env.wait_cycles(1000);
  stop.value = 1;
  row_settle(env, 1000);
  watch.record = 0;
  reg_read(env, ROW_REG_REF_FORCED, forced);
  reg_read(env, ROW_REG_REF_POSTPONED, postponed);
  if (rb < 0) begin
    env.error($sformatf("no refresh batch of VBA %0d on PC0 within %0d cycles of the stream's start", watch.vba,
                        4 * refi));
    test_finish(env);
    return;
  end

  // Each WR_row against the batch: ended before its first REFPB, or started
  // after its second. Admitted while the batch was owed means B after the
  // tick that made it owed, which is at least one interval before the first
  // REFPB at a cap of 1.
  foreach (writes[i]) begin
    cou_row_seq s;
    if (!writes[i].done || writes[i].abandoned) continue;
    s = row_find_seq(env, writes[i].addr, 1);
    if (s == null) begin
      env.error($sformatf("WR_row 0x%08h: no row sequence on PC0", writes[i].addr));
      continue;
    end
    if (s.last_col / 2 < ra) begin
      went_first++;
      if (writes[i].done_cycle > ra - refi && s.act_a / 2 > ra - refi) due_first++;
    end else if (s.act_a / 2 > rb) begin
      after++;
      if (writes[i].w_start_cycle + 64 < ra && writes[i].done_cycle > rb) held++;
    end else begin
      overlap++;
      env.error($sformatf("WR_row 0x%08h: sequence from cycle %0d to %0d overlaps the batch of its VBA (REFPB at %0d and %0d)",
                          writes[i].addr, s.act_a / 2, s.last_col / 2, ra, rb));
    end
  end
  $display("ROW_WR_REFRESH_BATCH VBA %0d: REFPB A at cycle %0d, B at %0d (+%0d); %0d WR_row, %0d ended before the batch (%0d of them admitted and started within the interval before it, while it was owed), %0d started after it (%0d with W data from 64 cycles or more before REFPB A and B after REFPB B, so held at admission), %0d overlapping; REF_FORCED %0d, REF_POSTPONED %0d; cover conditions: %0d WR_row admissions with a bank of the VBA owed refresh, the last %0d cycles before REFPB A, %0d cycles with a WR_row head held at a VBA closed by refresh",
           watch.vba, ra, rb, rb - ra, writes.size(), went_first, due_first, after, held, overlap, forced,
           postponed, watch.due_admits, ra - watch.last_due, watch.held_cycles);

  // Data of every row, read back through the scoreboard
  foreach (writes[i]) env.port[i % 4].submit(row_read(6'(8 + i % 8), writes[i].addr));
  test_finish(env);
  expect_at_least(env, "REF_FORCED with the VBA kept busy at a cap of 1", 1, forced);
  expect_at_least(env, "REF_POSTPONED with the VBA kept busy", 1, postponed);
  expect_at_least(env, "WR_row admitted while the batch was owed that ran before it", 1, due_first);
  expect_at_least(env, "WR_row with its W data before REFPB A and held at admission past REFPB B", 1, held);
  expect_at_least(env, "WR_row admissions with a bank of the VBA owed refresh (c_wr_row_refresh_due)", 1,
                  watch.due_admits);
  if (watch.last_due < 0 || watch.last_due >= ra || ra - watch.last_due > 2000) begin
    env.error($sformatf("last WR_row admission with the VBA owed refresh at cycle %0d: expected within 2000 cycles before the batch's REFPB A at %0d (c_wr_row_then_refresh_same_vba)",
                        watch.last_due, ra));
  end
  expect_at_least(env, "cycles with a WR_row head held at a VBA closed by refresh (c_wr_row_held_in_batch)", 1,
                  watch.held_cycles);
  expect_eq(env, "R beats checked by the scoreboard", 64 * writes.size(), test_sb.beats_checked);
endtask
