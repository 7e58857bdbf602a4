// =============================================================================
// test_ext_live.svh : live timing and weight writes under traffic
// =============================================================================

// =============================================================================
// Row read feed over random blocks
// =============================================================================
// One port reads 4 KB blocks with the row hint, each to a random
// pseudo-channel, VBA and row of its own rows, with a random ID in 0 to
// max_id. The feed keeps depth bursts unfinished, or with waiting set, that
// many bursts waiting on AR beyond those the port has accepted.
// cols_per_row adds that many 8-beat column reads after every RD_row, and
// cols_only sends column reads alone. With drawn set, each burst is instead
// an RD_row with probability 1 / (cols_per_row + 1) and a column read
// otherwise. A column read starts at a random 512-byte offset of a random
// 4 KB block, with an ID in 0 to col_max_id.
// With spread set, rows are drawn from the whole row space (less the
// maintenance row) and every block is preloaded before its first read.
class ext_row_feed;
  int       port;
  int       row_base;
  int       rows         = 4;
  int       depth        = 4;
  int       waiting      = 0;
  int       max_id       = 3;
  int       col_max_id   = 3;
  bit       cols_only    = 0;
  int       fixed_id     = -1;
  bit       alternate_pc = 0;
  int       cols_per_row = 0;
  bit       spread       = 0;
  bit       drawn        = 0;
  bit       stop;
  longint   beats;
  longint   row_bursts;
  longint   col_bursts;
  int       next_kind;
  bit       next_pc;

  function new(int port, int row_base);
    this.port     = port;
    this.row_base = row_base;
  endfunction

  function void preload(cou_env env);
    for (int r = 0; r < rows; r++) begin
      for (int pc = 0; pc < 2; pc++) begin
        for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 1'(pc), vba, row_base + r);
      end
    end
  endfunction

  // Blocks preloaded by any spread feed, since feeds may meet on a block
  static bit loaded[int unsigned];

  function bit [29:0] pick_base();
    bit pc = alternate_pc ? next_pc : 1'($urandom_range(1));
    next_pc = !pc;
    if (spread) return block_address(pc, $urandom_range(7), 0, $urandom_range(16382), 0);
    return block_address(pc, $urandom_range(7), 0, row_base + $urandom_range(rows - 1), 0);
  endfunction

  function void preload_burst(cou_env env, cou_axi_txn t);
    for (int i = 0; i < t.num_beats(); i++) begin
      bit [29:0] addr = t.addr + 30'(64 * i);
      if (loaded.exists(addr >> 6)) continue;
      loaded[addr >> 6] = 1'b1;
      void'(ext_preload(env, addr));
    end
  endfunction

  function bit [5:0] pick_id(int largest);
    if (fixed_id >= 0) return 6'(fixed_id);
    return 6'($urandom_range(largest));
  endfunction

  function bit pick_row();
    if (cols_only) return 1'b0;
    if (drawn) return $urandom_range(cols_per_row) == 0;
    return next_kind == 0;
  endfunction

  function cou_axi_txn next();
    bit         row = pick_row();
    bit [5:0]   id = pick_id(row ? max_id : col_max_id);
    cou_axi_txn t;
    if (row) begin
      t = row_read(id, pick_base());
      row_bursts++;
    end else begin
      t = new_read(id, pick_base() + 30'(512 * $urandom_range(7)), 7);
      col_bursts++;
    end
    next_kind = (next_kind + 1) % (cols_per_row + 1);
    beats += t.num_beats();
    return t;
  endfunction

  function bit wants_more(cou_env env);
    if (waiting > 0) return env.port[port].ar_pend.size() + int'(env.port[port].ar_busy) < waiting;
    return env.port[port].busy() < depth;
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (wants_more(env)) begin
        cou_axi_txn t = next();
        if (spread) preload_burst(env, t);
        env.port[port].submit(t);
      end
      env.wait_cycles(1);
    end
  endtask
endclass

task automatic ext_start_feeds(cou_env env, ext_row_feed feeds[$]);
  foreach (feeds[i]) begin
    automatic ext_row_feed f = feeds[i];
    fork
      f.run(env);
    join_none
  end
endtask

task automatic ext_stop_feeds(cou_env env, ext_row_feed feeds[$], longint limit);
  bit ok;
  foreach (feeds[i]) feeds[i].stop = 1;
  ext_wait_idle(env, limit, ok);
  if (!ok) env.error($sformatf("feeds not drained within %0d cycles of their stop", limit));
endtask

// =============================================================================
// timing_rewrite_live
// =============================================================================
// Random row and column traffic on every port while timing registers are
// rewritten every 200 to 500 cycles: T_CCDS and T_CCDL to random values with
// T_CCDS at most T_CCDL, T_RTP between 8 and 5, and T_RTW through 6, 3, 6
// and 8. +REWRITE=ccd, rtp or rtw limits the writes to one group (all by
// default). A new value applies to intervals that start after the write
// (interface specification, Command timing), so the device model holds an
// interval that starts during the APB write to the lower of the two values.
// The design's assertions stay on, and every R beat and the device contents
// are checked.
task automatic test_ext_timing_rewrite(cou_env env);
  int         rtw_steps[4] = '{6, 3, 6, 8};
  row_traffic gen;
  test_flag   done = new();
  string      which = "all";
  int         per_port = 400;
  int         ccds = 2;
  int         ccdl = 4;
  int         rtp = 8;
  int         rtw_step = 0;
  int         writes = 0;
  int         lowered = 0;
  int         final_reads;
  void'($value$plusargs("REWRITE=%s", which));
  void'($value$plusargs("BURSTS=%d", per_port));
  if (!(which inside {"all", "ccd", "rtp", "rtw"})) begin
    env.error($sformatf("+REWRITE=%s: expected all, ccd, rtp or rtw", which));
    return;
  end
  test_begin(env, 1500000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) random_knobs(env, p, 10, 70);
  gen = new(12);
  fork
    begin
      drive_traffic(env, gen, per_port, 8);
      done.value = 1;
    end
  join_none

  // Rewrites while the traffic runs
  while (!done.value) begin
    string kind;
    string name;
    int    value;
    int    old;
    int    pick;
    env.wait_cycles(200 + $urandom_range(300));
    pick = $urandom_range(2);
    kind = which;
    if (kind == "all") kind = (pick == 0) ? "ccd" : (pick == 1) ? "rtp" : "rtw";
    if (kind == "ccd") begin
      if ($urandom_range(1)) begin
        name = "T_CCDS";
        ccds = $urandom_range(2, ccdl < 4 ? ccdl : 4);
        value = ccds;
      end else begin
        name = "T_CCDL";
        ccdl = $urandom_range(ccds, 6);
        value = ccdl;
      end
    end else if (kind == "rtp") begin
      name  = "T_RTP";
      rtp   = (rtp == 8) ? 5 : 8;
      value = rtp;
    end else begin
      name     = "T_RTW";
      value    = rtw_steps[rtw_step];
      rtw_step = (rtw_step + 1) % 4;
    end
    old = env.dram[0].get_timing(name);
    env.program_timing(name, value);
    test_model.apb_write(timing_addr(timing_index(name)), value);
    writes++;
    if (value < old) lowered++;
    if (tb_verbose) env.info($sformatf("%s %0d to %0d at cycle %0d", name, old, value, env.cycle));
  end
  test_finish(env);

  // Every block and row touched is read once more when quiet
  for (int p = 0; p < 4; p++) quiet_knobs(env, p);
  for (int i = 0; i < gen.hot.size(); i++) env.port[i % 4].submit(new_read(6'd7, gen.hot[i], 0));
  foreach (gen.row_bases[i]) env.port[i % 4].submit(row_read(6'd8, gen.row_bases[i]));
  final_reads = gen.hot.size() + gen.row_bases.size();
  test_finish(env);

  $display("TIMING_REWRITE_LIVE (%s): %0d timing writes under traffic, %0d of them lowering a value, last T_CCDS %0d T_CCDL %0d T_RTP %0d T_RTW %0d, %0d bursts, %0d R beats checked",
           which, writes, lowered, env.dram[0].get_timing("T_CCDS"), env.dram[0].get_timing("T_CCDL"),
           env.dram[0].get_timing("T_RTP"), env.dram[0].get_timing("T_RTW"), 4 * per_port + final_reads,
           test_sb.beats_checked);
  expect_at_least(env, "timing writes under traffic", 10, writes);
  expect_at_least(env, "timing writes that lower a value", 3, lowered);
  expect_eq(env, "bursts answered", 4 * per_port + final_reads, test_sb.bursts_read + test_sb.bursts_written);
endtask

// =============================================================================
// weight_lower_rows
// =============================================================================
// Every port keeps four RD_row queued on random VBAs of both pseudo-channels,
// ports 0, 2 and 3 at weight 2. QOS_WEIGHT1 is written to +WEIGHT_FROM (8 by
// default) and a window measured, then lowered to +WEIGHT_TO (3 by default)
// and raised back eight times, 300 to 500 cycles apart, and finally lowered
// again for a second window. The other ports' weight of 2 keeps port 1's
// target share below the one-half cap of a reading port at weight 3, so the
// target falls with every lowering. Every burst must finish with its data
// checked, and port 1's share must follow the new weight: lower than before,
// and closer to its target share at the new weights.
task automatic test_ext_weight_lower_rows(cou_env env);
  localparam longint WARMUP  = 3000;
  localparam longint WINDOW  = 20000;
  localparam int     TOGGLES = 8;
  localparam int     PORT    = 1;
  int          from = 8;
  int          to = 3;
  int          weights[4] = '{2, 1, 2, 2};
  bit          every_port[4] = '{default: 1'b1};
  real         target_from[4];
  real         target_to[4];
  real         earlier[4];
  real         later[4];
  longint      beats[4];
  longint      start_beats[4];
  longint      total;
  ext_row_feed feeds[$];
  bit [11:0]   weight_reg;
  void'($value$plusargs("WEIGHT_FROM=%d", from));
  void'($value$plusargs("WEIGHT_TO=%d", to));
  weight_reg = cou_ref_model::REG_QOS_WEIGHT + 12'(4 * PORT);
  test_begin(env, WARMUP + 2 * WINDOW + 2 * TOGGLES * 500 + 100000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    ext_row_feed f = new(p, 1500 + 4 * p);
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
    f.depth = 4;
    f.preload(env);
    feeds.push_back(f);
    start_beats[p] = env.port[p].r_beats;
  end
  ext_start_feeds(env, feeds);
  env.wait_cycles(WARMUP);

  weights[PORT] = from;
  ext_target_shares(weights, every_port, every_port, target_from);
  reg_write(env, weight_reg, from);
  ext_window(env, WINDOW, beats);
  ext_shares(beats, earlier, total);
  $display("WEIGHT_LOWER_ROWS weights 2/%0d/2/2 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %.3f beats per cycle",
           from, WINDOW, earlier[0], earlier[1], earlier[2], earlier[3], real'(total) / real'(WINDOW));

  // Lowering writes with rows queued
  for (int k = 0; k < TOGGLES; k++) begin
    if (env.port[PORT].busy() == 0) env.error($sformatf("toggle %0d: expected port 1 rows queued", k));
    reg_write(env, weight_reg, to);
    env.wait_cycles(300 + $urandom_range(200));
    reg_write(env, weight_reg, from);
    env.wait_cycles(300 + $urandom_range(200));
  end
  weights[PORT] = to;
  ext_target_shares(weights, every_port, every_port, target_to);
  reg_write(env, weight_reg, to);
  ext_window(env, WINDOW, beats);
  ext_shares(beats, later, total);
  $display("WEIGHT_LOWER_ROWS weights 2/%0d/2/2 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %.3f beats per cycle, port 1 share %.4f at weight %0d (target %.4f) and %.4f at weight %0d (target %.4f)",
           to, WINDOW, later[0], later[1], later[2], later[3], real'(total) / real'(WINDOW), earlier[PORT], from,
           target_from[PORT], later[PORT], to, target_to[PORT]);
  if (!(later[PORT] < earlier[PORT])) begin
    env.error($sformatf("port 1 share after its weight fell from %0d to %0d: expected below %.4f, seen %.4f",
                        from, to, earlier[PORT], later[PORT]));
  end
  begin
    real distance_before = earlier[PORT] - target_to[PORT];
    real distance_after  = later[PORT] - target_to[PORT];
    if (distance_before < 0.0) distance_before = -distance_before;
    if (distance_after < 0.0) distance_after = -distance_after;
    if (!(distance_after < distance_before)) begin
      env.error($sformatf("port 1 share after the lowering: expected closer to its target %.4f than %.4f, seen %.4f",
                          target_to[PORT], earlier[PORT], later[PORT]));
    end
  end

  ext_stop_feeds(env, feeds, 60000);
  test_finish(env);
  for (int p = 0; p < 4; p++) begin
    expect_eq(env, $sformatf("port %0d R beats received against read beats requested", p), feeds[p].beats,
              env.port[p].r_beats - start_beats[p]);
  end
endtask
