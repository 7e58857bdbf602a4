// =============================================================================
// test_row_latency.svh : read latency with claimed rows passed by weight
// =============================================================================

// =============================================================================
// Row streams around a claimed VBA
// =============================================================================
// A port reads whole rows with the row hint on both pseudo-channels. A
// filler keeps every VBA of a pseudo-channel busy except the target one,
// and a feeder sends all its rows to the target VBA. Targets may move while
// the stream runs.
class pass_stream;
  int       port;
  int       row_base;
  bit       feeder;
  int       rows  = 2;
  int       depth = 8;
  int       ids   = 8;
  int       target[2];
  bit       stop;
  bit [5:0] next_id;
  int       next_row;
  longint   bursts;

  cou_axi_txn inflight[$];
  longint     pending[2];

  function new(int port, int row_base, bit feeder);
    this.port     = port;
    this.row_base = row_base;
    this.feeder   = feeder;
  endfunction

  function void preload(cou_env env);
    for (int r = 0; r < rows; r++) begin
      for (int pc = 0; pc < 2; pc++) begin
        for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 1'(pc), vba, row_base + r);
      end
    end
  endfunction

  function void retire();
    for (int i = inflight.size() - 1; i >= 0; i--) begin
      if (!inflight[i].done) continue;
      pending[inflight[i].addr[12]]--;
      inflight.delete(i);
    end
  endfunction

  // Even stock on both pseudo-channels, since AR order lets a full one
  // hold back requests for the other
  function bit [29:0] next_base();
    bit pc  = (pending[0] != pending[1]) ? (pending[1] < pending[0]) : 1'($urandom_range(1));
    int vba = target[pc];
    int row = row_base + next_row;
    next_row = (next_row + 1) % rows;
    if (!feeder) begin
      vba = $urandom_range(6);
      if (vba >= target[pc]) vba++;
    end
    return block_address(pc, vba, 0, row, 0);
  endfunction

  function cou_axi_txn next();
    cou_axi_txn t = row_read(next_id, next_base());
    next_id = 6'((next_id + 1) % ids);
    pending[t.addr[12]]++;
    inflight.push_back(t);
    bursts++;
    return t;
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      retire();
      while (env.port[port].busy() < depth) env.port[port].submit(next());
      env.wait_cycles(1);
    end
  endtask
endclass

// =============================================================================
// row_read_latency_passes
// =============================================================================
// Port 3 (weight 1) reads one 64-byte block at a time from the target VBA
// of a pseudo-channel. Port 2, at weight 1 or 2, keeps two RD_row queued on
// that VBA, and ports 0 and 1 (weights 8 and 4) stream RD_row to the other
// VBAs of both pseudo-channels, so whenever a claimed row is a candidate
// their rows come first by round credit or weight. Reads alternate the
// pseudo-channels, the targets move every phase, and each read starts after
// a random gap to sweep its arrival over the rounds of the row choice.
task automatic test_row_read_latency_passes(cou_env env);
  localparam int     PHASES       = 4;
  localparam int     READS        = 24;
  localparam int     MAX_GAP      = 400;
  localparam longint SETTLE       = 2000;
  localparam longint HANG         = 10000;
  localparam int     MISS_ROW     = 900;
  localparam int     READER       = 3;
  localparam int     MAX_REPORTED = 10;
  int         weights[4];
  pass_stream streams[$];
  pass_stream feeder;
  cou_axi_txn reads[$];
  int         seqs_own[$];
  int         seqs_other[$];
  longint     worst[2] = '{0, 0};
  longint     worst_handshake = 0;
  longint     sum = 0;
  int         worst_index = -1;
  int         over = 0;
  int         reported;
  longint     first;
  longint     last;
  bit         ok;
  test_begin(env, PHASES * (SETTLE + READS * (MAX_GAP + HANG / 4)) + 60000);
  wait_ready(env);

  // Weights and refresh
  weights = '{8, 4, 1 + $urandom_range(1), 1};
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  reg_write(env, ROW_REG_REF_CTRL, 32'd1);
  for (int pc = 0; pc < 2; pc++) begin
    for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 1'(pc), vba, MISS_ROW);
  end

  // Streams
  for (int p = 0; p < 3; p++) begin
    pass_stream s = new(p, 920 + 4 * p, p == 2);
    s.target = '{$urandom_range(7), $urandom_range(7)};
    s.preload(env);
    streams.push_back(s);
  end
  feeder = streams[2];
  env.info($sformatf("weights %0d/%0d/%0d/%0d, port 2 feeds the target VBAs, ports 0 and 1 stream the others, REF_CTRL cap 1",
                     weights[0], weights[1], weights[2], weights[3]));
  foreach (streams[i]) begin
    automatic pass_stream s = streams[i];
    fork
      s.run(env);
    join_none
  end

  first = env.cycle;
  for (int phase = 0; phase < PHASES; phase++) begin
    int target[2] = '{$urandom_range(7), $urandom_range(7)};
    foreach (streams[i]) streams[i].target = target;
    env.info($sformatf("phase %0d: target PC0 VBA %0d, PC1 VBA %0d", phase, target[0], target[1]));
    env.wait_cycles(SETTLE);

    for (int k = 0; k < READS; k++) begin
      bit         pc   = 1'(k % 2);
      bit [29:0]  addr = block_address(pc, target[pc], 1'($urandom_range(1)), MISS_ROW,
                                       $urandom_range(31));
      cou_axi_txn r    = new_read(6'(reads.size() % 8), addr, 0);
      cou_row_seq found[$];
      int         own = 0;
      bit         ok;
      env.wait_cycles($urandom_range(MAX_GAP));
      env.port[READER].submit(r);
      ext_wait_done(env, r, HANG, ok);
      if (!ok) begin
        env.error($sformatf("phase %0d read %0d: read of 0x%08h without its R beat after %0d cycles", phase,
                            k, addr, HANG));
        break;
      end
      row_seqs_in(env, pc, 2 * r.present_cycle, 2 * r.done_cycle, found);
      foreach (found[i]) if (found[i].vba == target[pc]) own++;
      reads.push_back(r);
      seqs_own.push_back(own);
      seqs_other.push_back(found.size() - own);
    end
  end
  last = env.cycle;

  // Waits from ARVALID to the R beat
  foreach (reads[k]) begin
    longint latency   = row_read_wait(reads[k]);
    longint handshake = reads[k].done_cycle - reads[k].accept_cycle;
    bit     pc        = reads[k].addr[12];
    sum += latency;
    if (latency > worst[pc]) worst[pc] = latency;
    if (worst_index < 0 || latency > row_read_wait(reads[worst_index])) worst_index = k;
    if (handshake > worst_handshake) worst_handshake = handshake;
    if (latency > ROW_READ_BOUND) over++;
  end
  $display("ROW_READ_LATENCY_PASSES 64-byte reads on port 3 (weight %0d) to a VBA fed by port 2 (weight %0d) beside rows of weights %0d and %0d: worst %0d cycles from ARVALID (PC0 %0d, PC1 %0d, %0d from the AR handshake), mean %0d over %0d reads and %0d cycles, bound %0d, %0d over",
           weights[3], weights[2], weights[0], weights[1], (worst[0] > worst[1]) ? worst[0] : worst[1],
           worst[0], worst[1], worst_handshake, (reads.size() == 0) ? 0 : sum / reads.size(), reads.size(),
           last - first, ROW_READ_BOUND, over);
  if (worst_index >= 0) begin
    env.info($sformatf("worst read 0x%08h: %0d row sequences of its VBA and %0d of other VBAs began between its ARVALID and its R beat",
                       reads[worst_index].addr, seqs_own[worst_index], seqs_other[worst_index]));
  end

  // Reads over the bound, the first few one by one to stay under the error limit
  reported = 0;
  foreach (reads[k]) begin
    longint latency = row_read_wait(reads[k]);
    if (latency <= ROW_READ_BOUND || reported >= MAX_REPORTED) continue;
    env.error($sformatf("read %0d: 64-byte read of 0x%08h (PC%0d VBA %0d) expected within %0d cycles of its ARVALID, seen %0d (AR handshake at +%0d, %0d row sequences of its VBA and %0d of others began during the wait)",
                        k, reads[k].addr, reads[k].addr[12], reads[k].addr[15:13], ROW_READ_BOUND, latency,
                        reads[k].accept_cycle - reads[k].present_cycle, seqs_own[k], seqs_other[k]));
    reported++;
  end
  if (over > reported) begin
    env.error($sformatf("%0d more reads over %0d cycles, %0d in all", over - reported, ROW_READ_BOUND, over));
  end
  env.info($sformatf("RD_row bursts streamed: port 0 %0d, port 1 %0d, port 2 %0d", streams[0].bursts,
                     streams[1].bursts, feeder.bursts));

  foreach (streams[i]) streams[i].stop = 1;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("streams not drained within 40000 cycles of their stop");
  test_finish(env);
  expect_at_least(env, "reads measured", PHASES * READS, reads.size());
  expect_at_least(env, "R beats checked by the scoreboard",
                  64 * (streams[0].bursts + streams[1].bursts + feeder.bursts) + reads.size(),
                  test_sb.beats_checked);
endtask
