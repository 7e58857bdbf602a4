// =============================================================================
// test_ext_stream.svh : read latency and bandwidth under streams
// =============================================================================

// =============================================================================
// Stream sources
// =============================================================================
// Column writes of one port into one pseudo-channel, to random blocks of its
// own rows. block_pct of the bursts are whole 4 KB blocks without the row hint.
class ext_write_stream;
  int       port;
  bit       pc;
  int       vba_first  = 0;
  int       vbas       = 4;
  int       row_base;
  int       rows       = 2;
  int       depth      = 16;
  int       block_pct  = 10;
  int       ids        = 8;
  bit       stop;
  bit [5:0] next_id;
  longint   bursts;
  longint   blocks;

  function new(int port, bit pc, int row_base);
    this.port     = port;
    this.pc       = pc;
    this.row_base = row_base;
  endfunction

  function cou_axi_txn next();
    int         vba = vba_first + $urandom_range(vbas - 1);
    int         row = row_base + $urandom_range(rows - 1);
    cou_axi_txn t;
    if ($urandom_range(99) < block_pct) begin
      t = new_write(next_id, block_address(pc, vba, 0, row, 0), 63);
      blocks++;
    end else begin
      t = new_write(next_id, block_address(pc, vba, 1'($urandom_range(1)), row, $urandom_range(31)),
                    0);
    end
    next_id = 6'((next_id + 1) % ids);
    bursts++;
    return t;
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (env.port[port].busy() < depth) env.port[port].submit(next());
      env.wait_cycles(1);
    end
  endtask
endclass

// Reads of whole 4 KB blocks without the row hint, row after row of one VBA
class ext_block_stream;
  int       port;
  bit       pc;
  int       vba;
  int       row_base;
  int       rows       = 16;
  int       depth      = 4;
  int       ids        = 4;
  bit       stop;
  int       next_row;
  bit [5:0] next_id;
  longint   bursts;

  function new(int port, bit pc, int vba, int row_base);
    this.port     = port;
    this.pc       = pc;
    this.vba      = vba;
    this.row_base = row_base;
  endfunction

  function void preload(cou_env env);
    for (int r = 0; r < rows; r++) ext_preload_row(env, pc, vba, row_base + r);
  endfunction

  function cou_axi_txn next();
    cou_axi_txn t = new_read(next_id, block_address(pc, vba, 0, row_base + next_row, 0), 63);
    next_row = (next_row + 1) % rows;
    next_id  = 6'((next_id + 1) % ids);
    bursts++;
    return t;
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (env.port[port].busy() < depth) env.port[port].submit(next());
      env.wait_cycles(1);
    end
  endtask
endclass

// R timing per port: AR to first beat, and first to last beat of a burst
class ext_r_timing extends cou_axi_observer;
  bit     enabled;
  longint accepted[4][64][$];
  bit     in_burst[4];
  longint first_beat[4];
  longint bursts[4];
  longint wait_sum[4];
  longint span_sum[4];

  virtual function void aw_accepted(int port, cou_axi_txn t, longint cycle);
  endfunction

  virtual function void w_done(int port, cou_axi_txn t, longint cycle);
  endfunction

  virtual function void b_received(int port, bit [5:0] id, bit [1:0] resp, longint cycle);
  endfunction

  virtual function void ar_accepted(int port, cou_axi_txn t, longint cycle);
    accepted[port][t.id].push_back(cycle);
  endfunction

  virtual function void r_received(int port, bit [5:0] id, bit [511:0] data, bit [1:0] resp,
                                   bit last, longint cycle);
    longint ar_cycle = cycle;
    if (!in_burst[port]) begin
      in_burst[port]   = 1;
      first_beat[port] = cycle;
      if (accepted[port][id].size() > 0) ar_cycle = accepted[port][id].pop_front();
      if (enabled) wait_sum[port] += cycle - ar_cycle;
    end
    if (last) begin
      in_burst[port] = 0;
      if (enabled) begin
        bursts[port]++;
        span_sum[port] += cycle - first_beat[port] + 1;
      end
    end
  endfunction

  virtual function void core_reset(longint cycle);
  endfunction

  function string text(int port);
    if (bursts[port] == 0) return "no burst completed";
    return $sformatf("%0d bursts, mean %0d cycles from AR to the first beat and %0d from the first beat to RLAST",
                     bursts[port], wait_sum[port] / bursts[port], span_sum[port] / bursts[port]);
  endfunction
endclass

// Column commands of one kind on one pseudo-channel in [first, last]
function automatic int ext_count_cmds(ext_cmd_log log, bit pc, bit write, longint first,
                                      longint last);
  int n = 0;
  foreach (log.cmds[i]) begin
    ext_cmd c = log.cmds[i];
    if (c.pc != pc || c.cycle < first || c.cycle > last) continue;
    if (write && c.kind inside {CMD_WR, CMD_WRA}) n++;
    if (!write && c.kind inside {CMD_RD, CMD_RDA}) n++;
  end
  return n;
endfunction

// =============================================================================
// read_behind_write_stream
// =============================================================================
task automatic test_ext_read_behind_write_stream(cou_env env);
  localparam int     SAMPLES    = 40;
  localparam int     READ_BOUND = 600;
  localparam longint HANG       = 5000;
  localparam int     WARMUP     = 2000;
  localparam int     WRITE_ROW  = 600;
  localparam int     MISS_ROW   = 620;
  localparam int     QUIET_ROW  = 630;
  ext_write_stream writers[3];
  ext_cmd_log      log;
  cou_axi_txn      reads[$];
  longint          worst      = 0;
  longint          sum        = 0;
  int              over       = 0;
  int              starved    = 0;
  int              waits_with_writes = 0;
  longint          first;
  longint          last;
  int              wr_cmds;
  int              rd_cmds;
  bit [31:0]       age_cap;
  int              hit_cap;
  ext_cmd_log      wlog;
  ext_adm_log      alog = new();
  longint          urgent_worst;
  int              urgent_over;
  int              urgent_checked;
  test_begin(env, 300000);
  log = new(env);
  log.record = 0;
  wlog = new(env);
  wlog.record = 0;
  fork
    log.run();
    wlog.run();
    ext_adm_watch(env, 0, alog);
  join_none
  wait_ready(env);

  // Register defaults only, so the age cap is the reset value
  age_cap = test_model.reg_by_addr[cou_ref_model::REG_WR_AGE_CAP].reset;
  reg_expect(env, cou_ref_model::REG_WR_AGE_CAP, age_cap, "WR_AGE_CAP at reset");
  hit_cap = int'(test_model.reg_by_addr[cou_ref_model::REG_HIT_CAP].reset);
  reg_expect(env, cou_ref_model::REG_HIT_CAP, hit_cap, "HIT_CAP at reset");

  // Read targets in PC0: other rows of the written VBAs, and the unwritten VBAs
  for (int vba = 0; vba < 8; vba++) begin
    ext_preload_row(env, 0, vba, (vba < 4) ? MISS_ROW : QUIET_ROW);
  end

  // Ports 1 to 3 stream writes into VBAs 0 to 3 of PC0. Every write from
  // here on is checked against the urgent-write bound.
  wlog.record = 1;
  alog.record = 1;
  for (int i = 0; i < 3; i++) begin
    automatic int q = i;
    writers[q] = new(q + 1, 1'b0, WRITE_ROW + 2 * q);
    fork
      writers[q].run(env);
    join_none
  end
  env.info($sformatf("read_behind_write_stream: WR_AGE_CAP %0d (reset value), ports 1 to 3 keep %0d writes each queued to VBAs 0 to 3 of PC0 (%0d%% of them 4 KB column writes), port 0 reads one 64-byte block at a time, bound %0d cycles from ARVALID to the first R beat",
                     age_cap, writers[0].depth, writers[0].block_pct, READ_BOUND));
  env.wait_cycles(WARMUP);

  log.cmds.delete();
  log.record = 1;
  first = env.cycle;
  for (int k = 0; k < SAMPLES; k++) begin
    bit         miss = (k % 2 == 0);
    int         vba  = (miss ? 0 : 4) + $urandom_range(3);
    bit [29:0]  addr = block_address(0, vba, 1'($urandom_range(1)), miss ? MISS_ROW : QUIET_ROW,
                                     $urandom_range(31));
    cou_axi_txn r    = new_read(6'(k % 8), addr, 0);
    bit         ok;
    for (int i = 0; i < 3; i++) if (env.port[i + 1].busy() == 0) starved++;
    env.port[0].submit(r);
    ext_wait_done(env, r, HANG, ok);
    if (!ok) begin
      env.error($sformatf("sample %0d: read of 0x%08h without its R beat after %0d cycles", k, addr, HANG));
      break;
    end
    reads.push_back(r);
    env.wait_cycles(50 + $urandom_range(200));
  end
  last = env.cycle;
  log.record = 0;
  foreach (writers[i]) writers[i].stop = 1;
  alog.record = 0;
  env.wait_cycles(3000);
  wlog.record = 0;
  ext_urgent_check(env, "read_behind_write_stream", alog, wlog, 0, int'(age_cap), hit_cap,
                   urgent_worst, urgent_over, urgent_checked);
  expect_at_least(env, "PC0 column writes checked against the urgent-write bound", SAMPLES,
                  urgent_checked);

  // Latency of every read, with the writes issued while it waited
  foreach (reads[k]) begin
    longint latency = reads[k].done_cycle - reads[k].present_cycle;
    int     during  = ext_count_cmds(log, 0, 1, reads[k].present_cycle, reads[k].done_cycle);
    sum += latency;
    if (latency > worst) worst = latency;
    if (during > 0) waits_with_writes++;
    env.info($sformatf("sample %0d: %s 0x%08h (VBA %0d) read in %0d cycles, %0d PC0 writes issued meanwhile",
                       k, (k % 2 == 0) ? "row miss on a written VBA" : "unwritten VBA",
                       reads[k].addr, reads[k].addr[15:13], latency, during));
    if (latency > READ_BOUND) begin
      env.error($sformatf("sample %0d: read of 0x%08h expected within %0d cycles of its ARVALID, seen %0d",
                          k, reads[k].addr, READ_BOUND, latency));
      over++;
    end
  end

  // The write load must have been there for the figure to mean anything
  wr_cmds = ext_count_cmds(log, 0, 1, first, last);
  rd_cmds = ext_count_cmds(log, 0, 0, first, last);
  env.info($sformatf("PC0 over %0d cycles: %0d write and %0d read commands, %0d of %0d reads waited behind writes",
                     last - first, wr_cmds, rd_cmds, waits_with_writes, reads.size()));
  foreach (writers[i]) begin
    env.info($sformatf("port %0d: %0d write bursts submitted, %0d of them 4 KB", writers[i].port,
                       writers[i].bursts, writers[i].blocks));
  end
  expect_eq(env, "samples at which a write port had nothing queued", 0, starved);
  expect_at_least(env, "PC0 write commands over the sampled period, against its read commands",
                  rd_cmds + 1, wr_cmds);
  expect_at_least(env, "reads whose wait saw PC0 write commands", reads.size() / 2,
                  waits_with_writes);
  expect_eq(env, "reads measured", SAMPLES, reads.size());

  test_finish(env);
  if (reads.size() > 0) begin
    $display("READ_BEHIND_WRITE_STREAM read latency: worst %0d, mean %0d cycles over %0d reads, bound %0d, %0d over the bound; writes: worst %0d cycles from urgent and oldest to the command over %0d writes, bound %0d, %0d over it",
             worst, sum / reads.size(), reads.size(), READ_BOUND, over, urgent_worst, urgent_checked,
             ext_urgent_bound(env, hit_cap), urgent_over);
  end
  expect_at_least(env, "R beats checked by the scoreboard", SAMPLES, test_sb.beats_checked);
endtask

// =============================================================================
// read_stream_bw
// =============================================================================
task automatic test_ext_read_stream_bw(cou_env env);
  localparam longint WARMUP     = 10000;
  localparam longint WINDOW     = 20000;
  localparam real    PEAK       = 2.0;
  localparam real    TARGET     = 0.9;
  localparam int     ROW_BASE   = 800;
  ext_block_stream streams[4];
  ext_cmd_log      log;
  ext_r_timing     timing;
  longint          beats[4];
  longint          total = 0;
  longint          first;
  longint          last;
  real             rate;
  test_begin(env, WARMUP + WINDOW + 60000);
  timing = new();
  env.add_observer(timing);
  log = new(env);
  log.record = 0;
  fork
    log.run();
  join_none
  wait_ready(env);

  // Port p streams VBA p, ports 0 and 1 in PC0, ports 2 and 3 in PC1
  for (int p = 0; p < 4; p++) begin
    streams[p] = new(p, 1'(p / 2), p, ROW_BASE);
    streams[p].preload(env);
  end
  env.info($sformatf("read_stream_bw: port p reads whole 4 KB blocks of VBA p without the row hint (len 63, INCR), rows %0d to %0d in turn, %0d bursts queued, RREADY always high. Ports 0 and 1 use PC0, ports 2 and 3 PC1",
                     ROW_BASE, ROW_BASE + streams[0].rows - 1, streams[0].depth));
  for (int p = 0; p < 4; p++) begin
    automatic int q = p;
    fork
      streams[q].run(env);
    join_none
  end
  env.wait_cycles(WARMUP);

  log.cmds.delete();
  cou_idle_pkg::clear();
  log.record             = 1;
  timing.enabled         = 1;
  cou_idle_pkg::enabled = 1;
  first = env.cycle;
  ext_window(env, WINDOW, beats);
  last = env.cycle - 1;
  log.record             = 0;
  timing.enabled         = 0;
  cou_idle_pkg::enabled = 0;

  for (int p = 0; p < 4; p++) begin
    total += beats[p];
    env.info($sformatf("port %0d (PC%0d VBA %0d): %0d R beats, %.3f beats per cycle, %s", p, p / 2, p,
                       beats[p], real'(beats[p]) / real'(WINDOW), timing.text(p)));
  end
  for (int pc = 0; pc < 2; pc++) begin
    int rd = ext_count_cmds(log, 1'(pc), 0, first, last);
    env.info($sformatf("PC%0d: %0d read commands, %.3f per cycle, %.3f R beats per cycle on its ports", pc,
                       rd, real'(rd) / real'(WINDOW),
                       real'(beats[2 * pc] + beats[2 * pc + 1]) / real'(WINDOW)));
  end
  rate = real'(total) / real'(WINDOW);
  $display("READ_STREAM_BW %0d cycles after %0d: port0 %.3f port1 %.3f port2 %.3f port3 %.3f, total %.3f beats per cycle (%.1f%% of the peak of %.0f), target at least %.3f",
           WINDOW, WARMUP, real'(beats[0]) / real'(WINDOW), real'(beats[1]) / real'(WINDOW),
           real'(beats[2]) / real'(WINDOW), real'(beats[3]) / real'(WINDOW), rate,
           100.0 * rate / PEAK, PEAK, TARGET * PEAK);
  cou_idle_pkg::report("READ_STREAM_BW");
  if (rate < TARGET * PEAK) begin
    env.error($sformatf("total read bandwidth: expected at least %.3f beats per cycle, seen %.3f",
                        TARGET * PEAK, rate));
  end

  for (int p = 0; p < 4; p++) streams[p].stop = 1;
  test_finish(env);
  total = 0;
  for (int p = 0; p < 4; p++) total += env.port[p].r_beats;
  expect_eq(env, "R beats checked by the scoreboard against R beats received", total,
            test_sb.beats_checked);
endtask
