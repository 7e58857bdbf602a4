// =============================================================================
// test_row_refresh_batch.svh : WR_row meeting the refresh batch of its VBA
// =============================================================================

// =============================================================================
// row_wr_refresh_batch
// =============================================================================
// All four ports keep WR_row to one VBA of PC0 queued, so that VBA is never
// idle. Its batch becomes owed at an interval tick and waits, WR_row admitted
// meanwhile run first, and with REF_CTRL at a cap of 1 the batch is forced at
// the next tick. The VBA then closes to admission, so the WR_row heads of the
// ports are held while bank A is refreshed and bank B is still due, and they
// run after the second REFPB. Every written row is read back through the
// scoreboard, and the device model checks every interval.
//
// Both cases are taken from the ports and the PHY alone. The ticks follow from
// the last REFPB of the sweep after reset and T_REFIPB, and a WR_row is
// admitted between its WLAST and its B, which is sent at admission.

// WLAST handshake of every write
class row_batch_wlast extends cou_axi_observer;
  longint wlast[cou_axi_txn];

  function void aw_accepted(int port, cou_axi_txn t, longint cycle);
  endfunction

  function void w_done(int port, cou_axi_txn t, longint cycle);
    wlast[t] = cycle;
  endfunction

  function void b_received(int port, bit [5:0] id, bit [1:0] resp, longint cycle);
  endfunction

  function void ar_accepted(int port, cou_axi_txn t, longint cycle);
  endfunction

  function void r_received(int port, bit [5:0] id, bit [511:0] data, bit [1:0] resp, bit last,
                           longint cycle);
  endfunction

  function void core_reset(longint cycle);
  endfunction
endclass

// First REFPB of bank A and the REFPB of bank B of the first batch of a VBA
// on PC0 after a cycle, or -1, and the number of batches after the sweep up
// to that one
function automatic void row_batch_find(cou_env env, int vba, longint after, output longint ra,
                                       output longint rb, output int index);
  cou_cmd_monitor m      = env.dram[0].mon;
  bit [3:0]       bank_a = cou_ref_model::vba_bank_a(3'(vba));
  ra    = -1;
  rb    = -1;
  index = 0;
  foreach (m.ref_time[i]) begin
    if (i < 2 * 8) continue;
    if (ra < 0 && !m.ref_bank[i][2]) index++;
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

  // A WR_row counts as admitted inside a window only with this margin on
  // either side, for the cycles from the engine's tick to the PHY
  localparam int EDGE = 8;
  localparam int STREAM_PHASE = 130;
  cou_axi_txn     writes[$];
  row_batch_wlast obs = new();
  test_flag       stop = new();
  cou_cmd_monitor m = env.dram[0].mon;
  int             vba;
  int             index;
  longint         start;
  longint         limit;
  longint         refi;
  longint         bound;
  longint         sweep_end;
  longint         owed_from;
  longint         forced_from;
  longint         ra;
  longint         rb;
  int             went_first = 0;
  int             due_first = 0;
  int             due_waited = 0;
  int             held = 0;
  int             after = 0;
  int             overlap = 0;
  int             next_row = 0;
  bit [31:0]      forced;
  bit [31:0]      postponed;
  test_begin(env, 200000);
  env.add_observer(obs);
  wait_ready(env);
  refi  = env.dram[0].get_timing("T_REFIPB");
  bound = row_cap_bound(env);
  reg_write(env, ROW_REG_REF_CTRL, 32'd1);
  reg_write(env, ROW_REG_REF_FORCED, 32'd0);
  reg_write(env, ROW_REG_REF_POSTPONED, 32'd0);

  // The sweep after reset is the first 16 REFPB of the log
  if (m.ref_time.size() < 2 * 8) begin
    env.error($sformatf("%0d REFPB on PC0 at ready, expected the 16 of the sweep", m.ref_time.size()));
    test_finish(env);
    return;
  end
  sweep_end = m.ref_time[2*8-1] / 2;

  // The interval ticks count from the end of the sweep. The streams start
  // at a fixed point between two ticks, so that the register writes above,
  // whose length follows the APB clock, do not move them against the ticks.
  while ((env.cycle - sweep_end) % refi != STREAM_PHASE) env.wait_cycles(1);

  // The VBA after the next batch in order, so the stream is in place before
  // its batch becomes owed
  vba = (m.ref_next_vba + 1) % 8;
  env.info($sformatf("WR_row streams to VBA %0d of PC0, REF_CTRL cap 1, T_REFIPB %0d, sweep ended at cycle %0d",
                     vba, refi, sweep_end));

  start = env.cycle;
  limit = start + 4 * refi;
  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    fork
      while (!stop.value) begin
        if (env.port[q].busy() < 2) begin
          cou_axi_txn t = row_write(6'(q), block_address(0, vba, 0, ROW_BASE + next_row, 0));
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
    row_batch_find(env, vba, start, ra, rb, index);
  end while (rb < 0 && env.cycle < limit);
  if (rb >= 0) env.wait_cycles(1000);
  stop.value = 1;
  row_settle(env, 1000);
  reg_read(env, ROW_REG_REF_FORCED, forced);
  reg_read(env, ROW_REG_REF_POSTPONED, postponed);
  if (rb < 0) begin
    env.error($sformatf("no refresh batch of VBA %0d on PC0 within %0d cycles of the stream's start", vba, 4 * refi));
    test_finish(env);
    return;
  end

  // Batch k after the sweep is owed from the cycle after tick k, and at a cap
  // of 1 the next tick forces it while it waits
  owed_from   = sweep_end + index * refi + 1;
  forced_from = owed_from + refi;
  if (ra < forced_from) begin
    env.error($sformatf("REFPB A of VBA %0d at cycle %0d, before the tick at %0d that forces its batch, although the VBA was kept busy",
                        vba, ra, forced_from - 1));
  end
  if (rb > forced_from + bound) begin
    env.error($sformatf("REFPB B of VBA %0d at cycle %0d, more than the bound of %0d cycles after the batch was forced at %0d",
                        vba, rb, bound, forced_from));
  end

  // Each WR_row against the batch: ended before its first REFPB, or started
  // after its second. One admitted while the batch was owed and not yet
  // forced runs first, unless the batch is forced before its ACT A, and none
  // is admitted while the forced batch closes the VBA.
  foreach (writes[i]) begin
    cou_row_seq s;
    longint     wl;
    if (!writes[i].done || writes[i].abandoned) continue;
    s = row_find_seq(env, writes[i].addr, 1);
    if (s == null) begin
      env.error($sformatf("WR_row 0x%08h: no row sequence on PC0", writes[i].addr));
      continue;
    end
    wl = obs.wlast.exists(writes[i]) ? obs.wlast[writes[i]] : -1;
    if (wl >= owed_from + EDGE && writes[i].done_cycle < forced_from - EDGE) begin
      if (s.last_col / 2 < ra) begin
        due_first++;
      end else if (s.act_a / 2 > rb) begin
        due_waited++;
      end
      if (s.act_a / 2 < forced_from && s.last_col / 2 >= ra) begin
        env.error($sformatf("WR_row 0x%08h admitted while the batch was owed (WLAST %0d, B %0d) had its ACT A at %0d, before the batch was forced at %0d, but ended at %0d, after REFPB A at %0d",
                            writes[i].addr, wl, writes[i].done_cycle, s.act_a / 2, forced_from, s.last_col / 2,
                            ra));
      end
    end
    if (writes[i].done_cycle > forced_from + EDGE && writes[i].done_cycle < rb - EDGE) begin
      env.error($sformatf("WR_row 0x%08h: B at cycle %0d, admitted while VBA %0d was closed by its forced batch (%0d to REFPB B at %0d)",
                          writes[i].addr, writes[i].done_cycle, vba, forced_from, rb));
    end
    if (s.last_col / 2 < ra) begin
      went_first++;
    end else if (s.act_a / 2 > rb) begin
      after++;
    end else begin
      overlap++;
      env.error($sformatf("WR_row 0x%08h: sequence from cycle %0d to %0d overlaps the batch of its VBA (REFPB at %0d and %0d)",
                          writes[i].addr, s.act_a / 2, s.last_col / 2, ra, rb));
    end
  end

  // A port's oldest WR_row with its B after REFPB B was its head at
  // admission throughout the batch when its data was in before REFPB A,
  // because a port admits in its request order and sends B at admission
  for (int p = 0; p < 4; p++) begin
    int first = -1;
    foreach (writes[i]) begin
      if (writes[i].port != p || !writes[i].done || writes[i].done_cycle <= rb) continue;
      if (first < 0 || writes[i].done_cycle < writes[first].done_cycle) first = i;
    end
    if (first >= 0 && obs.wlast.exists(writes[first]) && obs.wlast[writes[first]] < ra) held++;
  end
  $display("ROW_WR_REFRESH_BATCH VBA %0d: batch %0d after the sweep, owed from cycle %0d, forced from %0d, REFPB A at %0d, B at %0d (%0d after forced, bound %0d); %0d WR_row, %0d ended before the batch, %0d started after it, %0d admitted while the batch was owed and not forced (%0d of them ran before it, %0d after it because it was forced before their ACT A), %0d ports with a WR_row head held between the two REFPB, %0d overlapping; REF_FORCED %0d, REF_POSTPONED %0d",
           vba, index, owed_from, forced_from, ra, rb, rb - forced_from, bound, writes.size(), went_first,
           after, due_first + due_waited, due_first, due_waited, held, overlap, forced, postponed);

  // Data of every row, read back through the scoreboard
  foreach (writes[i]) env.port[i % 4].submit(row_read(6'(8 + i % 8), writes[i].addr));
  test_finish(env);
  expect_at_least(env, "REF_FORCED with the VBA kept busy at a cap of 1", 1, forced);
  expect_at_least(env, "REF_POSTPONED with the VBA kept busy", 1, postponed);
  expect_at_least(env, "WR_row admitted while the batch was owed and not yet forced, which ran before it", 1,
                  due_first);
  expect_at_least(env, "ports whose WR_row head was held at admission between REFPB A and REFPB B", 1, held);
  expect_eq(env, "R beats checked by the scoreboard", 64 * writes.size(), test_sb.beats_checked);
endtask
