// =============================================================================
// test_row_qos.svh : read latency beside row streams, shares with rows
// =============================================================================

// =============================================================================
// row_read_latency, row_read_latency_forced
// =============================================================================
// A read waits from its ARVALID to its first R beat. The specification does
// not say from which event the 600 cycles run, so the earliest one is taken,
// and the wait from the AR handshake is reported beside it.
function automatic longint row_read_wait(cou_axi_txn r);
  return r.done_cycle - r.present_cycle;
endfunction

// VBA of the next refresh batch of a pseudo-channel, and the cycle of the
// latest first REFPB of a batch (-1 if none yet)
function automatic void row_next_batch(cou_env env, bit pc, output int vba, output longint first);
  cou_cmd_monitor m = env.dram[pc].mon;
  int             last = m.ref_bank.size() - 1;
  vba   = 0;
  first = -1;
  if (last < 0) return;
  vba = ({m.ref_bank[last][3], m.ref_bank[last][1:0]} + 1) % 8;
  for (int i = last; i >= 0; i--) begin
    if (!m.ref_bank[i][2]) begin
      first = m.ref_time[i] / 2;
      return;
    end
  end
endfunction

// REFPB to either bank of a VBA in [first, last] cycles
function automatic bit row_batch_between(cou_env env, bit pc, int vba, longint first, longint last);
  bit [15:0] banks = row_refreshed(env, pc, first, last);
  bit [3:0]  bank_a = cou_ref_model::vba_bank_a(3'(vba));
  return banks[bank_a] || banks[bank_a + 4];
endfunction

// Port 0 reads one 64-byte block at a time while port 1 (weight 8) streams
// rows over both pseudo-channels and port 2 (weight 4) streams rows into the
// reader's own VBA.
//
// Without forced: port 0 has weight 2, REF_CTRL has a cap of 1 and half the
// reads go to VBA 3 of PC0, which port 2 streams.
//
// With forced: port 0 has weight 1, REF_CTRL has a cap of 0 so every batch is
// forced when it becomes owed, and port 2 streams into the VBA of the next
// batch of PC0. Every read goes to that VBA, timed around the interval tick,
// so it meets the rows pending there and the forced batch together.
task automatic row_latency_run(cou_env env, string label, bit forced);
  localparam int     MIN_SAMPLES = 60;
  localparam longint MIN_CYCLES  = 40000;
  localparam int     TICKS       = 14;
  localparam longint HANG        = 10000;
  localparam int     OWN_PC      = 0;
  localparam int     OWN_VBA     = 3;
  localparam int     MISS_ROW    = 700;
  int         weights[4];
  row_stream  streams[$];
  row_stream  s;
  cou_axi_txn reads[$];
  bit         own[$];
  bit         met[$];
  longint     worst = 0;
  longint     worst_own = 0;
  longint     worst_met = 0;
  longint     worst_handshake = 0;
  longint     sum = 0;
  int         over = 0;
  int         batches_met = 0;
  longint     first;
  longint     last;
  bit [15:0]  refreshed;
  bit [31:0]  forced_count;
  longint     t_refi;
  bit [3:0]   bank_a = cou_ref_model::vba_bank_a(3'(OWN_VBA));
  test_begin(env, MIN_CYCLES + 200000);
  wait_ready(env);

  weights = '{2, 8, 4, 2};
  if (forced) weights[0] = 1;
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  reg_write(env, ROW_REG_REF_CTRL, forced ? 32'd0 : 32'd1);
  reg_write(env, ROW_REG_REF_FORCED, 32'd0);
  t_refi = env.dram[OWN_PC].get_timing("T_REFIPB");
  for (int pc = 0; pc < 2; pc++) begin
    for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 1'(pc), vba, MISS_ROW);
  end

  s = new(1, 720);
  s.preload(env);
  streams.push_back(s);
  s = new(2, 740);
  s.only_pc  = OWN_PC;
  s.only_vba = OWN_VBA;
  s.rows     = 4;
  s.preload(env);
  streams.push_back(s);
  if (forced) begin
    int     vba;
    longint batch;
    row_next_batch(env, 1'(OWN_PC), vba, batch);
    s.only_vba = vba;
  end
  row_start_streams(env, streams);
  env.wait_cycles(3000);

  first = env.cycle;
  if (!forced) begin
    for (int k = 0; k < 100000 && (k < MIN_SAMPLES || env.cycle - first < MIN_CYCLES); k++) begin
      bit         to_own = (k % 2 == 0);
      bit         pc     = to_own ? 1'(OWN_PC) : 1'($urandom_range(1));
      int         vba    = to_own ? OWN_VBA : $urandom_range(7);
      bit [29:0]  addr   = block_address(pc, vba, 1'($urandom_range(1)), MISS_ROW, $urandom_range(31));
      cou_axi_txn r      = new_read(6'(k % 8), addr, 0);
      bit         ok;
      env.port[0].submit(r);
      ext_wait_done(env, r, HANG, ok);
      if (!ok) begin
        env.error($sformatf("sample %0d: read of 0x%08h without its R beat after %0d cycles", k, addr, HANG));
        break;
      end
      reads.push_back(r);
      own.push_back(to_own);
      met.push_back(row_batch_between(env, r.addr[12], r.addr[15:13], r.present_cycle, r.done_cycle));
      env.wait_cycles(50 + $urandom_range(200));
    end
  end else begin
    for (int tick = 0; tick < TICKS; tick++) begin
      int     vba;
      longint batch;
      longint target;
      longint limit;
      bit     seen = 0;
      row_next_batch(env, 1'(OWN_PC), vba, batch);
      streams[1].only_vba = vba;
      target = batch + t_refi - 60;
      env.wait_cycles((target - 350 + $urandom_range(250)) - env.cycle);

      // Reads back to back until the batch of the VBA has been issued
      limit = env.cycle + 2000;
      while (!seen && env.cycle < limit) begin
        bit [29:0]  addr = block_address(1'(OWN_PC), vba, 1'($urandom_range(1)), MISS_ROW,
                                         $urandom_range(31));
        cou_axi_txn r    = new_read(6'(reads.size() % 8), addr, 0);
        bit         ok;
        env.port[0].submit(r);
        ext_wait_done(env, r, HANG, ok);
        if (!ok) begin
          env.error($sformatf("tick %0d: read of 0x%08h without its R beat after %0d cycles", tick, addr,
                              HANG));
          break;
        end
        reads.push_back(r);
        own.push_back(1'b1);
        met.push_back(row_batch_between(env, 1'(OWN_PC), vba, r.present_cycle, r.done_cycle));
        if (met[$]) seen = 1;
        if (row_batch_between(env, 1'(OWN_PC), vba, target - t_refi / 2, env.cycle)) begin
          seen = 1;
        end
      end
      if (!seen) env.info($sformatf("tick %0d: no batch of PC%0d VBA %0d seen by cycle %0d", tick, OWN_PC,
                                    vba, env.cycle));
    end
  end
  last = env.cycle;
  refreshed = row_refreshed(env, 1'(OWN_PC), first, last);
  reg_read(env, ROW_REG_REF_FORCED, forced_count);

  foreach (reads[k]) begin
    longint latency   = row_read_wait(reads[k]);
    longint handshake = reads[k].done_cycle - reads[k].accept_cycle;
    sum += latency;
    if (latency > worst) worst = latency;
    if (handshake > worst_handshake) worst_handshake = handshake;
    if (own[k] && latency > worst_own) worst_own = latency;
    if (met[k]) begin
      batches_met++;
      if (latency > worst_met) worst_met = latency;
    end
    if (latency > ROW_READ_BOUND) begin
      env.error($sformatf("sample %0d: 64-byte read of 0x%08h (%s%s) expected within %0d cycles of its ARVALID, seen %0d (AR handshake at +%0d)",
                          k, reads[k].addr, own[k] ? "streamed VBA" : "other VBA",
                          met[k] ? ", batch of its VBA during the wait" : "", ROW_READ_BOUND, latency,
                          reads[k].accept_cycle - reads[k].present_cycle));
      over++;
    end
  end
  $display("%s 64-byte reads on a weight-%0d port beside row streams, refresh on, REF_CTRL cap %0d: worst %0d cycles from ARVALID (%0d from the AR handshake), %0d to the streamed VBA, %0d with a batch of its VBA during the wait (%0d such reads), mean %0d over %0d reads and %0d cycles, bound %0d, %0d over, REF_FORCED %0d",
           label, weights[0], forced ? 0 : 1, worst, worst_handshake, worst_own, worst_met, batches_met,
           (reads.size() == 0) ? 0 : sum / reads.size(), reads.size(), last - first, ROW_READ_BOUND,
           over, forced_count);
  env.info($sformatf("row bursts streamed: port 1 %0d, port 2 %0d; banks of PC%0d refreshed while sampling %016b",
                     streams[0].row_bursts, streams[1].row_bursts, OWN_PC, refreshed));
  if (!forced && (!refreshed[bank_a] || !refreshed[bank_a + 4])) begin
    env.error($sformatf("expected a refresh batch of the streamed VBA %0d (banks %0d and %0d) while sampling, seen banks %016b",
                        OWN_VBA, bank_a, bank_a + 4, refreshed));
  end
  if (forced) begin
    expect_at_least(env, "forced batches (REF_FORCED) at a cap of 0", TICKS, forced_count);
    expect_at_least(env, "reads whose wait saw a forced batch of their own VBA", TICKS / 2, batches_met);
  end else begin
    expect_at_least(env, "reads measured", MIN_SAMPLES, reads.size());
  end
  row_stop_streams(env, streams);
  test_finish(env);
endtask

task automatic test_row_read_latency(cou_env env);
  row_latency_run(env, "ROW_READ_LATENCY", 0);
endtask

task automatic test_row_read_latency_forced(cou_env env);
  row_latency_run(env, "ROW_READ_LATENCY_FORCED", 1);
endtask

// =============================================================================
// row_starve_mirror
// =============================================================================
// The mirror case: port 0 issues RD_row to a VBA whose banks ports 1 to 3
// keep busy with 64-byte reads. Each RD_row must be served. The specification
// states no bound for it, so the wait is reported and held to the progress
// limit only.
task automatic test_row_starve_mirror(cou_env env);
  localparam int     SAMPLES = 12;
  localparam longint HANG    = 20000;
  localparam bit     PC      = 1;
  localparam int     VBA     = 5;
  test_flag   stop = new();
  longint     worst = 0;
  int         done = 0;
  test_begin(env, SAMPLES * HANG + 60000);
  wait_ready(env);

  // Ports 1 to 3 keep 24 reads each queued to both banks of the VBA
  for (int i = 0; i < 3; i++) ext_preload_row(env, PC, VBA, 760 + i);
  for (int i = 0; i < 3; i++) begin
    automatic int q = i + 1;
    fork
      while (!stop.value) begin
        while (env.port[q].busy() < 24) begin
          env.port[q].submit(new_read(6'($urandom_range(7)),
                                      block_address(PC, VBA, 1'($urandom_range(1)), 759 + q,
                                                    $urandom_range(31)), 0));
        end
        env.wait_cycles(1);
      end
    join_none
  end
  for (int r = 0; r < 4; r++) ext_preload_row(env, PC, VBA, 780 + r);
  env.wait_cycles(2000);

  for (int k = 0; k < SAMPLES; k++) begin
    cou_axi_txn t = row_read(6'(k % 4), block_address(PC, VBA, 0, 780 + k % 4, 0));
    bit         ok;
    env.port[0].submit(t);
    ext_wait_done(env, t, HANG, ok);
    if (!ok) begin
      env.error($sformatf("RD_row %0d to PC%0d VBA %0d not served within %0d cycles beside 64-byte reads",
                          k, PC, VBA, HANG));
      break;
    end
    if (t.done_cycle - t.accept_cycle > worst) worst = t.done_cycle - t.accept_cycle;
    done++;
    env.wait_cycles($urandom_range(100));
  end
  $display("ROW_STARVE_MIRROR RD_row beside 64-byte reads to its VBA: %0d of %0d served, worst %0d cycles from AR to RLAST (no bound stated, limit %0d)",
           done, SAMPLES, worst, HANG);
  stop.value = 1;
  test_finish(env);
  expect_eq(env, "RD_row served", SAMPLES, done);
endtask

// =============================================================================
// shares_8422_rows, shares_8422_mix
// =============================================================================
task automatic row_shares(cou_env env, string label, int row_pct);
  localparam longint WARMUP    = 5000;
  localparam longint WINDOW    = 100000;
  localparam int     WINDOWS   = 2;
  localparam longint STEP      = 10000;
  int           weights[4] = '{8, 4, 2, 2};
  row_stream    streams[$];
  ext_share_log log;
  longint       all_beats = 0;
  int           ar_limit;
  test_begin(env, WARMUP + WINDOWS * WINDOW + 80000);
  wait_ready(env);

  // Diagnostic only: +SHARE_AR_LIMIT=<n> lets every port have n reads
  // outstanding in place of the testbench's 32, so that the port decides
  // when to refuse AR
  if ($value$plusargs("SHARE_AR_LIMIT=%d", ar_limit)) begin
    for (int p = 0; p < 4; p++) env.port[p].max_rd_outstanding = ar_limit;
    env.info($sformatf("diagnostic run: up to %0d reads outstanding per port", ar_limit));
  end

  for (int p = 0; p < 4; p++) begin
    row_stream s = new(p, 820 + 4 * p);
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
    s.row_pct = row_pct;
    // More bursts than the port's 32 table entries and two AR buffer entries,
    // so AR always has a read waiting and the port stays backlogged.
    s.depth   = 40;
    s.preload(env);
    streams.push_back(s);
  end
  env.info($sformatf("%s: every port reads consecutive 4 KB blocks of its own rows over both pseudo-channels, %0d%% of them RD_row and the rest 8 x 64-byte column reads, weights 8/4/2/2, every 100,000-cycle window on a 10,000-cycle step checked",
                     label, row_pct));
  row_start_streams(env, streams);
  env.wait_cycles(WARMUP);

  log = new(STEP);
  log.run(env, int'(WINDOWS * WINDOW / STEP));
  void'(ext_check_shares(env, label, log, WINDOW, weights, all_beats));

  // A weight-8 port whose rows pass the lighter ports' queued rows waits less
  env.info($sformatf("%s: mean RD_row wait from AR to RLAST %0d %0d %0d %0d cycles (ports 0 to 3)", label,
                     streams[0].mean_row_wait(), streams[1].mean_row_wait(),
                     streams[2].mean_row_wait(), streams[3].mean_row_wait()));
  $display("%s bandwidth: %.3f R beats per cycle over %0d cycles, %.1f%% of the peak of 2",
           label, real'(all_beats) / real'(WINDOWS * WINDOW), WINDOWS * WINDOW,
           50.0 * real'(all_beats) / real'(WINDOWS * WINDOW));
  row_stop_streams(env, streams);
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard", all_beats, test_sb.beats_checked);
endtask

task automatic test_row_shares_rows(cou_env env);
  row_shares(env, "SHARES_8422_ROWS", 100);
endtask

task automatic test_row_shares_mix(cou_env env);
  row_shares(env, "SHARES_8422_MIX", 50);
endtask

// =============================================================================
// weight_rewrite_rows
// =============================================================================
task automatic test_row_weight_rewrite(cou_env env);
  localparam longint WARMUP = 3000;
  localparam longint WINDOW = 20000;
  row_stream streams[$];
  longint    beats[4];
  real       earlier[4];
  real       later[4];
  longint    total;
  longint    start_beats[4];
  int        queued_before;
  int        queued_after;
  test_begin(env, WARMUP + 2 * WINDOW + 80000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    row_stream s = new(p, 860 + 4 * p);
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), 32'd1);
    s.depth = 16;
    s.preload(env);
    streams.push_back(s);
    start_beats[p] = env.port[p].r_beats;
  end
  row_start_streams(env, streams);
  env.wait_cycles(WARMUP);
  ext_window(env, WINDOW, beats);
  ext_shares(beats, earlier, total);
  $display("WEIGHT_REWRITE_ROWS weights 1/1/1/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %.3f beats per cycle",
           WINDOW, earlier[0], earlier[1], earlier[2], earlier[3], real'(total) / real'(WINDOW));

  queued_before = env.port[2].outstanding();
  reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'h8, 32'd8);
  queued_after = env.port[2].outstanding();
  env.info($sformatf("QOS_WEIGHT2 rewritten to 8 with %0d port 2 RD_row bursts outstanding before the APB write and %0d after",
                     queued_before, queued_after));
  if (queued_before == 0 || queued_after == 0) begin
    env.error($sformatf("port 2 row bursts outstanding across the weight rewrite: expected nonzero, seen %0d before and %0d after",
                        queued_before, queued_after));
  end

  ext_window(env, WINDOW, beats);
  ext_shares(beats, later, total);
  $display("WEIGHT_REWRITE_ROWS weights 1/1/8/1 (%0d cycles): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, %.3f beats per cycle, port 2 share %.4f before and %.4f after (weight shares 0.2500 and %.4f)",
           WINDOW, later[0], later[1], later[2], later[3], real'(total) / real'(WINDOW), earlier[2], later[2],
           8.0 / 11.0);
  if (!(later[2] > earlier[2])) begin
    env.error($sformatf("port 2 share after its weight rose from 1 to 8: expected above %.4f, seen %.4f",
                        earlier[2], later[2]));
  end

  row_stop_streams(env, streams);
  test_finish(env);
  for (int p = 0; p < 4; p++) begin
    expect_eq(env, $sformatf("port %0d R beats received against read beats requested", p),
              streams[p].beats, env.port[p].r_beats - start_beats[p]);
  end
endtask
