// =============================================================================
// test_ext_sched.svh : column scheduler, queues and write drain
// =============================================================================

// Read of one block, latency from AR handshake to the last R beat
task automatic ext_read_once(cou_env env, int port, bit [5:0] id, bit [29:0] addr, longint limit,
                             output cou_axi_txn r, output bit ok);
  r = new_read(id, addr, 0);
  env.port[port].submit(r);
  ext_wait_done(env, r, limit, ok);
endtask

// Single-beat reads of random blocks of a list until stopped
task automatic ext_block_reader(cou_env env, int port, bit [29:0] blocks[$], int depth,
                                test_flag stop);
  int id = 0;
  while (!stop.value) begin
    while (env.port[port].busy() < depth) begin
      env.port[port].submit(new_read(6'(id), blocks[$urandom_range(blocks.size() - 1)], 0));
      id = (id + 1) % 8;
    end
    env.wait_cycles(1);
  end
endtask

// =============================================================================
// Urgent-write bound
// =============================================================================
// Column writes admitted to one pseudo-channel, in admission order, with the
// cycle of the command that serves each (WR or WRA, or the RD of a
// read-modify-write)
class ext_adm_write;
  longint cycle;
  int     src;
  int     bank;
  int     row;
  int     col;
  bit     partial;
  longint issue = -1;
endclass

class ext_adm_log;
  ext_adm_write writes[$];
  bit           record = 0;
endclass

// Admissions are taken from the pseudo-channel's admission net, which the
// interface specification names as the ordering point. Sampled at the
// falling edge with env.cycle, like the PHY command log.
task automatic ext_adm_watch(cou_env env, int pc, ext_adm_log alog);
  forever begin
    @(negedge env.sys.clk);
    if (alog.record && tb_top.dut.i_rst_n === 1'b1 && tb_top.dut.adm_valid[pc] === 1'b1
        && tb_top.dut.adm[pc].req.write === 1'b1 && tb_top.dut.adm[pc].req.row === 1'b0) begin
      ext_adm_write w = new();
      w.cycle   = env.cycle;
      w.src     = int'(tb_top.dut.adm[pc].src);
      w.bank    = int'(tb_top.dut.adm[pc].req.bank);
      w.row     = int'(tb_top.dut.adm[pc].req.row_addr);
      w.col     = int'(tb_top.dut.adm[pc].req.col);
      w.partial = (tb_top.dut.adm[pc].req.word_partial != '0);
      alog.writes.push_back(w);
    end
  end
endtask

// Urgent-write bound of the interface specification (section Quality of
// service): a column write becomes urgent WR_AGE_CAP + 4 cycles after its
// admission, and once it is urgent and no older write is queued it is
// issued within the returned number of cycles. Timings are read from the
// device model in tCK and rounded up to controller cycles.
function automatic longint ext_urgent_bound(cou_env env, int hit_cap);
  localparam int BATCH_CYCLES = 8;
  localparam int RD_ENTRIES   = 64;
  int     t_wl    = env.dram[0].get_timing("WL");
  int     t_wtr   = env.dram[0].get_timing("T_WTR");
  int     t_rtw   = env.dram[0].get_timing("T_RTW");
  int     t_ccdl  = env.dram[0].get_timing("T_CCDL");
  int     t_rtp   = env.dram[0].get_timing("T_RTP");
  int     t_wr    = env.dram[0].get_timing("T_WR");
  int     t_rp    = env.dram[0].get_timing("T_RP");
  int     t_rcdwr = env.dram[0].get_timing("T_RCDWR");
  int     recover = (t_rtp > t_wl + 2 + t_wr) ? t_rtp : t_wl + 2 + t_wr;
  longint read_batch;
  longint turn;
  longint hits;
  longint reopen;
  read_batch = (t_wl + 2 + t_wtr + 1) / 2 + BATCH_CYCLES + 1;
  turn       = (t_rtw + 1) / 2 + 2;
  hits       = (RD_ENTRIES - 1 + hit_cap) * ((t_ccdl + 1) / 2);
  reopen     = (recover + t_rp + t_rcdwr + 1) / 2;
  return read_batch + turn + hits + reopen + read_batch + turn;
endfunction

// Matches each admitted write with its command and checks the bound.
// Returns the longest wait from urgent and oldest to the command, and the
// number of writes over the bound.
task automatic ext_urgent_check(cou_env env, string label, ext_adm_log alog, ext_cmd_log log,
                                int pc, int wr_age_cap, int hit_cap, output longint worst,
                                output int over, output int checked);
  longint bound = ext_urgent_bound(env, hit_cap);
  longint older_issue = -1;
  longint limit;
  longint ref_term;
  bit     own_refresh = 0;
  bit     used[int];
  int     first_k = 0;
  int     t_rrds  = env.dram[0].get_timing("T_RRDS");
  int     t_rcdrd = env.dram[0].get_timing("T_RCDRD");
  int     t_rcdwr = env.dram[0].get_timing("T_RCDWR");
  int     t_wl    = env.dram[0].get_timing("WL");
  int     t_wr    = env.dram[0].get_timing("T_WR");
  int     t_rp    = env.dram[0].get_timing("T_RP");
  int     t_rrefd = env.dram[0].get_timing("T_RREFD");
  int     t_rfcpb = env.dram[0].get_timing("T_RFCPB");

  // Forced batch bound B of the refresh section, then tRFCpb
  ref_term = 128 + (t_rrds + ((t_rcdrd > t_rcdwr) ? t_rcdrd : t_rcdwr) + t_wl + 2 + t_wr + t_rp
                    + t_rrefd + 1) / 2 + 16 + (t_rfcpb + 1) / 2;
  worst   = 0;
  over    = 0;
  checked = 0;
  foreach (alog.writes[i]) begin
    ext_adm_write w = alog.writes[i];
    longint       start;

    // Commands are logged in cycle order and admissions too, so the search
    // starts at the first command after this admission
    while (first_k < log.cmds.size() && log.cmds[first_k].cycle <= w.cycle) first_k++;
    for (int k = first_k; k < log.cmds.size(); k++) begin
      ext_cmd c = log.cmds[k];
      if (used.exists(k) || c.pc != pc) continue;
      if (c.bank != w.bank || c.row != w.row || c.col != w.col) continue;
      if (w.partial ? !(c.kind inside {CMD_RD, CMD_RDA}) : !(c.kind inside {CMD_WR, CMD_WRA})) continue;
      used[k] = 1;
      w.issue = c.cycle;
      break;
    end
    // A maintenance write admitted just before the log stopped may still be
    // queued. It is left out, and later writes do not wait for it.
    if (w.issue < 0 && w.src == MAINT_REQ) continue;
    if (w.issue < 0) begin
      env.error($sformatf("%s: write admitted at cycle %0d to bank %0d row %0d col %0d has no command in the log",
                          label, w.cycle, w.bank, w.row, w.col));
      over++;
      continue;
    end
    start = w.cycle + wr_age_cap + 4;
    if (older_issue > start) start = older_issue;
    checked++;

    // Refresh terms: a batch of the write's own VBA, one cycle per other REFPB
    limit = bound;
    for (int k = first_k; k < log.cmds.size() && log.cmds[k].cycle <= w.issue; k++) begin
      ext_cmd c = log.cmds[k];
      if (c.pc != pc || c.kind != CMD_REFPB) continue;
      if (((c.bank >> 1) & 4) + (c.bank & 3) == ((w.bank >> 1) & 4) + (w.bank & 3)) own_refresh = 1;
      else limit++;
    end
    if (own_refresh) limit += ref_term;
    own_refresh = 0;
    if (w.issue - start > worst) worst = w.issue - start;
    if (w.issue - start > limit) begin
      over++;
      env.error($sformatf("%s: write to bank %0d row %0d col %0d admitted at cycle %0d, urgent and oldest from cycle %0d, issued at %0d: %0d cycles against the urgent-write bound of %0d",
                          label, w.bank, w.row, w.col, w.cycle, start, w.issue, w.issue - start, limit));
    end
    if (w.issue > older_issue) older_issue = w.issue;
  end
endtask

// Cycles from each write's B until the device holds the model's value
task automatic ext_device_drain(cou_env env, cou_axi_txn writes[$], longint limit, string label,
                                output longint worst);
  longint settled[$];
  int     left = writes.size();
  longint start = env.cycle;
  worst = 0;
  foreach (writes[i]) settled.push_back(-1);
  while (left > 0) begin
    foreach (writes[i]) begin
      cou_ref_value v;
      bit [29:0]    a = writes[i].addr;
      if (settled[i] >= 0 || !writes[i].done) continue;
      if (!test_sb.expected_block(a, v)) continue;
      if (env.dram[cou_ref_model::addr_pc(a)].peek(cou_ref_model::addr_bank(a),
                                                   cou_ref_model::addr_row(a),
                                                   cou_ref_model::addr_col(a)) == v.stored(test_model))
      begin
        settled[i] = env.cycle - writes[i].done_cycle;
        if (settled[i] > worst) worst = settled[i];
        left--;
      end else if (env.cycle - writes[i].done_cycle > limit) begin
        env.error($sformatf("%s: write 0x%08h not in the device %0d cycles after its B, expected within %0d",
                            label, a, env.cycle - writes[i].done_cycle, limit));
        settled[i] = limit;
        left--;
      end
    end
    if (env.cycle - start > 4 * limit + 40000) begin
      env.error($sformatf("%s: %0d writes without B or device data after %0d cycles", label, left,
                          env.cycle - start));
      return;
    end
    if (left > 0) env.wait_cycles(1);
  end
endtask

// =============================================================================
// hot_page
// =============================================================================
task automatic ext_hot_phase(cou_env env, ext_cmd_log log, string label, int age_cap, int hit_cap,
                             int row_base, output longint worst, output bit ok);
  localparam int HOT_BANK   = 1;
  localparam int HOT_ROW    = 10;
  localparam int SAMPLES    = 6;
  localparam int RD_ENTRIES = 64;
  localparam int ALLOWANCE  = 64;
  int        t_rtp   = env.dram[0].get_timing("T_RTP");
  int        t_rp    = env.dram[0].get_timing("T_RP");
  int        t_rcdrd = env.dram[0].get_timing("T_RCDRD");
  int        rd_lat  = env.dram[0].get_timing("RD_LAT");
  longint    bound;
  longint    sum = 0;
  bit [29:0] hot[$];
  test_flag  stop = new();

  // Admission within the age cap, then every older entry and the capped run of
  // hits at tCCDL, then the row change and the read latency
  bound = age_cap + 2 * (RD_ENTRIES - 1 + hit_cap) + (t_rtp + t_rp + t_rcdrd + 1) / 2 + rd_lat +
          ALLOWANCE;
  reg_write(env, cou_ref_model::REG_QOS_AGE_CAP, age_cap);
  reg_write(env, cou_ref_model::REG_HIT_CAP, hit_cap);
  env.info($sformatf("%s: QOS_AGE_CAP %0d, HIT_CAP %0d, latency bound %0d = age cap + 2 x (%0d - 1 + %0d) + (tRTP + tRP + tRCDRD) / 2 + RD_LAT %0d + allowance %0d",
                     label, age_cap, hit_cap, bound, RD_ENTRIES, hit_cap, rd_lat, ALLOWANCE));

  for (int c = 0; c < 32; c++) hot.push_back(block_address(0, HOT_BANK, 0, HOT_ROW, c));
  fork
    ext_block_reader(env, 0, hot, 40, stop);
    ext_block_reader(env, 1, hot, 40, stop);
  join_none
  env.wait_cycles(1500);

  worst = 0;
  ok    = 1;
  for (int k = 0; k < SAMPLES; k++) begin
    cou_axi_txn r;
    longint     latency;
    int         row = row_base + k;
    int         hits = 0;
    longint     act = -1;
    log.cmds.delete();
    log.record = 1;
    ext_read_once(env, 2, 6'(k), block_address(0, HOT_BANK, 0, row, k), bound + 2000, r, ok);
    log.record = 0;
    if (!ok) begin
      env.error($sformatf("%s sample %0d: read of bank %0d row %0d not done within %0d cycles", label, k,
                          HOT_BANK, row, bound + 2000));
      return;
    end
    latency = r.done_cycle - r.accept_cycle;
    sum += latency;
    if (latency > worst) worst = latency;
    foreach (log.cmds[i]) begin
      ext_cmd c = log.cmds[i];
      if (c.pc != 0 || c.bank != HOT_BANK || c.cycle < r.accept_cycle || act >= 0) continue;
      if (c.kind == CMD_ACT && c.row == row) act = c.cycle;
      else if (c.kind inside {CMD_RD, CMD_RDA} && c.row == HOT_ROW) hits++;
    end
    env.info($sformatf("%s sample %0d: miss to row %0d read in %0d cycles, %0d hot-row reads issued between its AR and its ACT (ACT at cycle %0d)",
                       label, k, row, latency, hits, act));
    if (latency > bound) begin
      env.error($sformatf("%s sample %0d: miss latency expected at most %0d cycles, seen %0d", label, k,
                          bound, latency));
    end
    if (act < 0) env.error($sformatf("%s sample %0d: expected an ACT of row %0d on bank %0d, seen none",
                                     label, k, row, HOT_BANK));
    env.wait_cycles(100 + $urandom_range(200));
  end
  stop.value = 1;
  test_finish(env);
  env.info($sformatf("%s: miss latency worst %0d, mean %0d cycles, bound %0d", label, worst,
                     sum / SAMPLES, bound));
endtask

task automatic test_ext_hot_page(cou_env env);
  ext_cmd_log log;
  longint     worst[3];
  bit         ok;
  test_begin(env, 200000);
  log = new(env);
  log.record = 0;
  fork
    log.run();
  join_none
  for (int c = 0; c < 32; c++) void'(ext_preload(env, block_address(0, 1, 0, 10, c)));
  for (int r = 11; r < 40; r++) begin
    for (int c = 0; c < 32; c++) void'(ext_preload(env, block_address(0, 1, 0, r, c)));
  end

  ext_hot_phase(env, log, "defaults", 1024, 16, 11, worst[0], ok);
  if (ok) ext_hot_phase(env, log, "age cap 64", 64, 16, 21, worst[1], ok);
  if (ok) ext_hot_phase(env, log, "age cap 64, hit cap 4", 64, 4, 31, worst[2], ok);
  if (!ok) return;
  $display("HOT_PAGE worst miss latency: %0d cycles at defaults, %0d at QOS_AGE_CAP 64, %0d at QOS_AGE_CAP 64 and HIT_CAP 4",
           worst[0], worst[1], worst[2]);
  expect_at_least(env, "R beats checked by the scoreboard", 18, test_sb.beats_checked);
endtask

// =============================================================================
// full_queues
// =============================================================================
// The column read and write queues of both pseudo-channels are first filled
// on purpose (ext_full_queues_fill). The write drain under a read flood is checked against the urgent-write
// bound of the specification, from admission to the command. The time from
// B until the device holds the data is reported against a hang limit.
task automatic test_ext_full_queues(cou_env env);
  localparam longint DRAIN_LIMIT = 5000;
  localparam longint LIMIT       = 80000;
  cou_axi_txn writes[$];
  cou_axi_txn batch[$];
  bit [29:0]  pool[$];
  test_flag   stop = new();
  int         peak_rd = 0;
  int         peak_wr = 0;
  longint     worst;
  longint     worst_under;
  int         wr_age_cap;
  int         hit_cap;
  bit         ok;
  ext_cmd_log log;
  ext_adm_log alog = new();
  longint     urgent_worst;
  int         urgent_over;
  int         urgent_checked;
  test_begin(env, 600000);
  log = new(env);
  log.record = 0;
  fork
    log.run();
    ext_adm_watch(env, 0, alog);
  join_none

  // Column read and write queues of both pseudo-channels filled on purpose
  ext_full_queues_fill(env);

  // WR_AGE_CAP is left at its reset value, taken from the model's register map
  wr_age_cap = int'(test_model.reg_by_addr[cou_ref_model::REG_WR_AGE_CAP].reset);

  // Read targets: two rows of every VBA of PC0
  for (int vba = 0; vba < 8; vba++) begin
    for (int r = 0; r < 2; r++) begin
      ext_preload_row(env, 0, vba, 300 + r);
      for (int i = 0; i < 64; i++) pool.push_back(block_address(0, vba, i % 2, 300 + r, i / 2));
    end
  end

  // Every port: 32 reads of 4 blocks and 16 writes of 2 blocks, all to PC0
  for (int p = 0; p < 4; p++) begin
    for (int i = 0; i < 32; i++) begin
      bit [29:0] a = block_address(0, $urandom_range(7), 0, 300 + $urandom_range(1),
                                   2 * $urandom_range(15));
      env.port[p].submit(new_read(6'(i % 8), a, 3));
    end
    for (int i = 0; i < 16; i++) begin
      cou_axi_txn w = new_write(6'(i % 4), block_address(0, (i + p) % 8, 0, 310 + p, 2 * i), 1);
      writes.push_back(w);
      env.port[p].submit(w);
    end
  end
  begin
    longint start = env.cycle;
    int     busy;
    do begin
      int rd = 0;
      int wr = 0;
      busy = 0;
      for (int p = 0; p < 4; p++) begin
        rd += env.port[p].n_rd_out;
        wr += env.port[p].n_wr_out;
        busy += env.port[p].busy();
      end
      if (4 * rd > peak_rd) peak_rd = 4 * rd;
      if (2 * wr > peak_wr) peak_wr = 2 * wr;
      if (busy != 0) env.wait_cycles(1);
    end while (busy != 0 && env.cycle - start < LIMIT);
    if (busy != 0) begin
      env.error($sformatf("flood: %0d bursts not done within %0d cycles", busy, LIMIT));
      return;
    end
    env.info($sformatf("flood done in %0d cycles, peak %0d read and %0d write pieces in flight to PC0",
                       env.cycle - start, peak_rd, peak_wr));
  end
  expect_at_least(env, "peak 64-byte reads in flight to PC0 (over the 64 read entries)", 65, peak_rd);
  expect_at_least(env, "peak 64-byte writes in flight to PC0 (over the 32 write entries)", 33, peak_wr);

  // Every write was answered, so a read from any port must see it
  foreach (writes[i]) begin
    cou_axi_txn r = new_read(6'd9, writes[i].addr, 1);
    env.port[(i + 1) % 4].submit(r);
    ext_wait_done(env, r, 20000, ok);
    if (!ok || r.rdata.size() != 2) begin
      env.error($sformatf("read-back of 0x%08h: not done or wrong beat count", writes[i].addr));
      continue;
    end
    for (int b = 0; b < 2; b++) begin
      if (r.rdata[b] != writes[i].data[b]) begin
        env.error($sformatf("read-back of 0x%08h beat %0d after B: expected %h, seen %h", writes[i].addr,
                            b, writes[i].data[b], r.rdata[b]));
      end
    end
  end

  // Write drain under a read flood, below and above the programmed high watermark
  reg_expect(env, cou_ref_model::REG_WR_AGE_CAP, wr_age_cap, "WR_AGE_CAP at reset");
  hit_cap = int'(test_model.reg_by_addr[cou_ref_model::REG_HIT_CAP].reset);
  reg_expect(env, cou_ref_model::REG_HIT_CAP, hit_cap, "HIT_CAP at reset");
  reg_write(env, cou_ref_model::REG_WR_WATERMARK, (32'd2 << 8) | 32'd8);
  env.info($sformatf("WR_WATERMARK high 8 low 2, WR_AGE_CAP %0d (reset value): each write must be issued within %0d cycles of being urgent and the oldest queued write, and must reach the device within %0d cycles of its B (hang limit)",
                     wr_age_cap, ext_urgent_bound(env, hit_cap), DRAIN_LIMIT));
  log.cmds.delete();
  log.record  = 1;
  alog.record = 1;
  fork
    ext_block_reader(env, 0, pool, 40, stop);
    ext_block_reader(env, 1, pool, 40, stop);
    ext_block_reader(env, 2, pool, 40, stop);
  join_none
  env.wait_cycles(1000);

  batch.delete();
  for (int i = 0; i < 4; i++) batch.push_back(new_write(6'(i), block_address(0, 2 * i, i % 2, 320, i), 0));
  foreach (batch[i]) env.port[3].submit(batch[i]);
  ext_device_drain(env, batch, DRAIN_LIMIT, "4 writes under the watermark", worst_under);

  batch.delete();
  for (int i = 0; i < 20; i++) begin
    batch.push_back(new_write(6'(i % 4), block_address(0, i % 8, i % 2, 321 + i / 8, i), 0));
  end
  foreach (batch[i]) env.port[3].submit(batch[i]);
  ext_device_drain(env, batch, DRAIN_LIMIT, "20 writes over the watermark", worst);
  alog.record = 0;
  env.wait_cycles(100);
  log.record = 0;
  ext_urgent_check(env, "full_queues", alog, log, 0, wr_age_cap, hit_cap, urgent_worst, urgent_over,
                   urgent_checked);
  expect_at_least(env, "PC0 column writes checked against the urgent-write bound", 24, urgent_checked);
  $display("FULL_QUEUES write drain under a read flood: worst %0d cycles from urgent and oldest to the command over %0d writes, bound %0d, %0d over it; worst %0d cycles from B to the device for 4 writes below the high watermark, %0d for 20 writes over it (hang limit %0d)",
           urgent_worst, urgent_checked, ext_urgent_bound(env, hit_cap), urgent_over, worst_under, worst,
           DRAIN_LIMIT);

  stop.value = 1;
  test_finish(env);
  expect_eq(env, "write bursts checked by the scoreboard", 64 + 24 + EXT_FILL_WRITES, test_sb.bursts_written);
endtask

// =============================================================================
// sched_c1, sched_c2, sched_c3
// =============================================================================
class ext_step;
  int  cycle;
  bit  write;
  int  row;
endclass

function automatic ext_step ext_mk(int cycle, bit write, int row);
  ext_step s = new();
  s.cycle = cycle;
  s.write = write;
  s.row   = row;
  return s;
endfunction

// One scenario on one bank of PC0, from port 0 with ID 0. With jitter, each
// gap between steps moves by up to jitter cycles either way, order kept.
task automatic ext_replay(cou_env env, ext_cmd_log log, bit pc, int bank, ext_step steps[$],
                          int jitter, string label, output bit ok);
  localparam int HANG = 2048;
  cou_axi_txn txns[$];
  bit [29:0]  rows[2];
  longint     last = 0;
  string      seq = "";
  ok = 1;
  rows[0] = cou_ref_model::dram_addr(pc, 4'(bank), 14'd0, 5'd0);
  rows[1] = cou_ref_model::dram_addr(pc, 4'(bank), 14'd1, 5'd0);
  log.cmds.delete();
  log.record = 1;

  foreach (steps[i]) begin
    cou_axi_txn t;
    int         gap = (i == 0) ? 0 : steps[i].cycle - steps[i - 1].cycle;
    if (jitter > 0 && i > 0) gap += $urandom_range(2 * jitter) - jitter;
    if (gap < 0) gap = 0;
    env.wait_cycles(gap);
    if (steps[i].write) t = new_write(6'd0, rows[steps[i].row], 0);
    else t = new_read(6'd0, rows[steps[i].row], 0);
    env.port[0].submit(t);
    txns.push_back(t);
  end

  foreach (txns[i]) begin
    bit done;
    ext_wait_done(env, txns[i], HANG, done);
    if (!done) begin
      env.error($sformatf("%s: %s not done within %0d cycles", label, txns[i].sprint(), HANG));
      ok = 0;
      return;
    end
  end
  log.record = 0;
  foreach (txns[i]) if (txns[i].done_cycle > last) last = txns[i].done_cycle;
  foreach (txns[i]) begin
    seq = {seq, $sformatf(" %s@%0d-%0d", txns[i].write ? "WR" : "RD",
                          txns[i].present_cycle - txns[0].present_cycle,
                          txns[i].done_cycle - txns[0].present_cycle)};
  end
  seq = {seq, " |"};
  foreach (log.cmds[i]) begin
    if (log.cmds[i].pc == pc && log.cmds[i].bank == bank) begin
      seq = {seq, $sformatf(" %s r%0d@%0d", log.cmds[i].kind.name(), log.cmds[i].row,
                            log.cmds[i].cycle - txns[0].present_cycle)};
    end
  end
  env.info($sformatf("%s: %0d requests done in %0d cycles, requests and bank commands:%s", label,
                     txns.size(), last - txns[0].present_cycle, seq));

  // After every B, both blocks must hold their last write or their preload
  for (int r = 0; r < 2; r++) begin
    bit [511:0] expected;
    cou_axi_txn check;
    bit         done;
    if (!ext_expected(env, rows[r], expected)) begin
      env.error($sformatf("%s: no settled model value for 0x%08h", label, rows[r]));
      continue;
    end
    for (int i = txns.size() - 1; i >= 0; i--) begin
      if (txns[i].write && txns[i].addr == rows[r]) begin
        if (txns[i].data[0] != expected) begin
          env.error($sformatf("%s: model value of 0x%08h is not the last write", label, rows[r]));
        end
        break;
      end
    end
    ext_read_once(env, 0, 6'd0, rows[r], HANG, check, done);
    if (!done || check.rdata.size() != 1 || check.rdata[0] != expected) begin
      env.error($sformatf("%s: read-back of 0x%08h after every B: expected %h, seen %h", label, rows[r],
                          expected, (check.rdata.size() > 0) ? check.rdata[0] : '0));
      ok = 0;
    end
  end
endtask

// Runs 0 to 7 use the model's watermarks at default timing. Runs 8 to 15
// stretch tRCDRD so the writes arrive while the first read still waits for
// its column slot. Runs 16 to 23 do the same on PC1 with a high watermark of 1,
// because two writes to one block may share one queue entry.
task automatic ext_sched_case(cou_env env, string name, ext_step steps[$]);
  localparam int RUNS         = 24;
  localparam int LONG_RCDRD   = 64;
  ext_cmd_log log;
  test_begin(env, 300000);
  log = new(env);
  log.record = 0;
  fork
    log.run();
  join_none
  wait_ready(env);
  env.info($sformatf("%s: port 0 ID 0. Run n uses bank n %% 16 of PC0 for n < 16 and of PC1 after. Runs 0 to 7: WR_WATERMARK high 2 low 1. Runs 8 to 15: also T_RCDRD %0d. Runs 16 to 23: T_RCDRD %0d, high 1 low 0. Runs 0, 8 and 16 keep the spacing of the model, the others move each gap by up to 3 cycles",
                     name, LONG_RCDRD, LONG_RCDRD));
  for (int n = 0; n < RUNS; n++) begin
    void'(ext_preload(env, cou_ref_model::dram_addr(n / 16, 4'(n % 16), 14'd0, 5'd0)));
    void'(ext_preload(env, cou_ref_model::dram_addr(n / 16, 4'(n % 16), 14'd1, 5'd0)));
  end
  for (int n = 0; n < RUNS; n++) begin
    bit ok;
    if (n == 0) reg_write(env, cou_ref_model::REG_WR_WATERMARK, (32'd1 << 8) | 32'd2);
    if (n == 8) env.program_timing("T_RCDRD", LONG_RCDRD);
    if (n == 16) reg_write(env, cou_ref_model::REG_WR_WATERMARK, 32'd1);
    ext_replay(env, log, 1'(n / 16), n % 16, steps, (n % 8 == 0) ? 0 : 3,
               $sformatf("%s run %0d pc %0d bank %0d", name, n, n / 16, n % 16), ok);
    if (!ok) return;
    env.wait_cycles(50);
  end
  test_finish(env);
endtask

task automatic test_ext_sched_c1(cou_env env);
  ext_step steps[$];
  steps.push_back(ext_mk(1, 0, 0));
  steps.push_back(ext_mk(4, 1, 1));
  steps.push_back(ext_mk(5, 1, 1));
  ext_sched_case(env, "C1", steps);
endtask

task automatic test_ext_sched_c2(cou_env env);
  ext_step steps[$];
  steps.push_back(ext_mk(1, 0, 0));
  steps.push_back(ext_mk(4, 1, 0));
  steps.push_back(ext_mk(5, 1, 0));
  ext_sched_case(env, "C2", steps);
endtask

task automatic test_ext_sched_c3(cou_env env);
  ext_step steps[$];
  steps.push_back(ext_mk(1, 1, 0));
  steps.push_back(ext_mk(2, 0, 0));
  steps.push_back(ext_mk(3, 1, 1));
  steps.push_back(ext_mk(5, 0, 1));
  ext_sched_case(env, "C3", steps);
endtask

// =============================================================================
// write_read_load
// =============================================================================
task automatic ext_write_read_phase(cou_env env, string label, bit row_load, int samples, int row,
                                    output longint worst, output longint mean);
  localparam int READ_BOUND = 600;
  ext_stream streams[3];
  longint    sum = 0;
  worst = 0;
  for (int p = 0; p < 3; p++) begin
    automatic int q = p;
    streams[q] = new(q);
    streams[q].row_base = 400 + 2 * q;
    streams[q].row = row_load;
    streams[q].depth = row_load ? 8 : 40;
    fork
      streams[q].run(env);
    join_none
  end
  env.wait_cycles(2000);

  for (int i = 0; i < samples; i++) begin
    bit [29:0]  addr = block_address(i % 2, (i * 3) % 8, i % 2, row, i);
    cou_axi_txn w    = new_write(6'd1, addr, 0);
    cou_axi_txn r;
    bit         ok;
    longint     latency;
    env.port[3].submit(w);
    ext_wait_done(env, w, 20000, ok);
    if (!ok) begin
      env.error($sformatf("%s: write 0x%08h not answered within 20000 cycles", label, addr));
      break;
    end
    ext_read_once(env, 3, 6'd1, addr, 20000, r, ok);
    if (!ok) begin
      env.error($sformatf("%s: read 0x%08h not done within 20000 cycles", label, addr));
      break;
    end
    latency = r.done_cycle - r.present_cycle;
    sum += latency;
    if (latency > worst) worst = latency;
    if (r.rdata[0] != w.data[0]) begin
      env.error($sformatf("%s: read of 0x%08h after its B: expected %h, seen %h", label, addr, w.data[0],
                          r.rdata[0]));
    end
    if (row_load && latency > READ_BOUND) begin
      env.error($sformatf("%s: read after write of 0x%08h expected within %0d cycles of its ARVALID, seen %0d (AR handshake at +%0d)",
                          label, addr, READ_BOUND, latency, r.accept_cycle - r.present_cycle));
    end
    env.wait_cycles($urandom_range(200));
  end
  mean = sum / samples;
  for (int p = 0; p < 3; p++) streams[p].stop = 1;
  test_finish(env);
endtask

task automatic test_ext_write_read_load(cou_env env);
  longint worst[2];
  longint mean[2];
  test_begin(env, 400000);
  for (int p = 0; p < 3; p++) begin
    for (int pc = 0; pc < 2; pc++) begin
      for (int vba = 0; vba < 8; vba++) begin
        for (int r = 0; r < 2; r++) ext_preload_row(env, 1'(pc), vba, 400 + 2 * p + r);
      end
    end
  end
  env.info("write_read_load: a read on port 3 (weight 1) after the B of a write to its block. Under row load the bound is the specification's 600 cycles for a 64-byte read while another port streams rows, from ARVALID to the R beat. Under column read load the specification states no figure, so the wait is reported only");
  ext_write_read_phase(env, "column load", 0, 16, 500, worst[0], mean[0]);
  ext_write_read_phase(env, "row load", 1, 16, 501, worst[1], mean[1]);
  $display("WRITE_READ_LOAD read wait after B from ARVALID: column load worst %0d mean %0d (no figure stated), row load worst %0d mean %0d cycles (bound 600)",
           worst[0], mean[0], worst[1], mean[1]);
  expect_at_least(env, "R beats checked by the scoreboard", 32, test_sb.beats_checked);
endtask
