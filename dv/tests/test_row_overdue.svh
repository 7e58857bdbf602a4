// =============================================================================
// test_row_overdue.svh : overdue RD_row behind claims on other VBAs
// =============================================================================

// =============================================================================
// Port and PHY bookkeeping
// =============================================================================
// Rows of the streaming ports accepted and activated per VBA of PC0, the
// 64-byte reads now waiting per VBA, and the first R beat of one watched
// burst. A row is counted as started at its ACT A on the PHY, so accepted
// minus started is the number still queued at the port or in the row queue.
class ovd_tracker extends cou_axi_observer;
  int     row_lo;
  int     row_hi;
  int     streamers[$];
  int     accepted[8];
  int     started[8];
  longint last_accept[8];
  int     claimers_on[8];
  int     victim_vba;
  int     watch_port = -1;
  int     watch_id;
  longint watch_first = -1;

  function new(int row_lo, int row_hi);
    this.row_lo = row_lo;
    this.row_hi = row_hi;
  endfunction

  function int queued(int vba);
    return accepted[vba] - started[vba];
  endfunction

  function bit is_streamer(int port);
    foreach (streamers[i]) if (streamers[i] == port) return 1'b1;
    return 1'b0;
  endfunction

  function void aw_accepted(int port, cou_axi_txn t, longint cycle);
  endfunction

  function void w_done(int port, cou_axi_txn t, longint cycle);
  endfunction

  function void b_received(int port, bit [5:0] id, bit [1:0] resp, longint cycle);
  endfunction

  function void ar_accepted(int port, cou_axi_txn t, longint cycle);
    int vba = t.addr[15:13];
    if (!is_streamer(port) || t.addr[12] != 1'b0) return;
    accepted[vba]++;
    last_accept[vba] = cycle;
  endfunction

  function void r_received(int port, bit [5:0] id, bit [511:0] data, bit [1:0] resp, bit last,
                           longint cycle);
    if (port == watch_port && id == watch_id && watch_first < 0) watch_first = cycle;
  endfunction

  function void core_reset(longint cycle);
  endfunction

  // ACT A of a streamed row on PC0, seen mid-cycle
  task run(cou_env env);
    forever begin
      @(negedge env.sys.clk);
      for (int p = 0; p < 2; p++) begin
        bit [3:0] bank = env.phy[0].vif.cmd_bank[p];
        int       row  = int'(env.phy[0].vif.cmd_row[p]);
        if (env.phy[0].vif.cmd_valid[p] !== 1'b1 || env.phy[0].vif.cmd_kind[p] != CMD_ACT) continue;
        if (bank[2] || row < row_lo || row > row_hi) continue;
        started[{bank[3], bank[1:0]}]++;
      end
    end
  endtask
endclass

// =============================================================================
// Row streams on PC0 around the victim VBA
// =============================================================================
// A streaming port keeps depth RD_row bursts submitted, each to a VBA of PC0
// other than the victim's, that no 64-byte read is waiting on and that holds
// fewer than two queued rows. With pair_pct it prefers a VBA that already
// holds one, so that a claim finds two rows to put ahead.
class ovd_stream;
  int         port;
  int         row_base;
  int         rows     = 2;
  int         depth    = 3;
  int         pair_pct = 50;
  bit         stop;
  bit [5:0]   next_id;
  int         next_row;
  longint     bursts;
  ovd_tracker track;

  function new(int port, int row_base, ovd_tracker track);
    this.port     = port;
    this.row_base = row_base;
    this.track    = track;
  endfunction

  function int pick_vba();
    int open[$];
    int paired[$];
    int any;
    for (int vba = 0; vba < 8; vba++) begin
      if (vba == track.victim_vba || track.claimers_on[vba] != 0 || track.queued(vba) >= 2) continue;
      open.push_back(vba);
      if (track.queued(vba) == 1) paired.push_back(vba);
    end
    if (paired.size() != 0 && $urandom_range(99) < pair_pct) return paired[$urandom_range(paired.size() - 1)];
    if (open.size() != 0) return open[$urandom_range(open.size() - 1)];
    any = $urandom_range(6);
    return (any >= track.victim_vba) ? any + 1 : any;
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      while (env.port[port].busy() < depth) begin
        bit [29:0]  base = block_address(0, pick_vba(), 0, row_base + next_row, 0);
        cou_axi_txn t    = row_read(next_id, base);
        next_id  = 6'((next_id + 1) % 8);
        next_row = (next_row + 1) % rows;
        env.port[port].submit(t);
        bursts++;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// =============================================================================
// Claiming 64-byte reads
// =============================================================================
// Up to depth 64-byte reads at a time, each to the VBA of PC0 with the most
// queued streamed rows and no read of its own, so that the read's head is
// held by bank exclusion and claims that VBA. The next read waits in the
// port queue behind the held one, ready to claim as soon as it is admitted.
// A VBA whose latest row was accepted in the last few cycles is skipped,
// since the read could be admitted ahead of it.
class ovd_claimer;
  localparam longint ADMIT_CYCLES = 8;
  int         port;
  int         miss_row;
  int         first_id;
  int         depth  = 2;
  bit         enable = 1;
  bit         stop;
  int         next_id;
  longint     hang;
  ovd_tracker track;
  cou_axi_txn inflight[$];
  cou_axi_txn reads[$];

  function new(int port, int miss_row, int first_id, longint hang, ovd_tracker track);
    this.port     = port;
    this.miss_row = miss_row;
    this.first_id = first_id;
    this.hang     = hang;
    this.track    = track;
  endfunction

  function int pick_vba(cou_env env);
    int best  = -1;
    int most  = 0;
    for (int vba = 0; vba < 8; vba++) begin
      int n = track.queued(vba);
      if (vba == track.victim_vba || track.claimers_on[vba] != 0) continue;
      if (env.cycle - track.last_accept[vba] < ADMIT_CYCLES) continue;
      if (n > most || (n == most && n > 0 && $urandom_range(1))) begin
        best = vba;
        most = n;
      end
    end
    return best;
  endfunction

  function void retire();
    for (int i = inflight.size() - 1; i >= 0; i--) begin
      if (!inflight[i].done) continue;
      track.claimers_on[inflight[i].addr[15:13]]--;
      reads.push_back(inflight[i]);
      inflight.delete(i);
    end
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      int vba;
      retire();
      if (inflight.size() != 0 && inflight[0].present_cycle >= 0 && env.cycle - inflight[0].present_cycle > hang) begin
        env.error($sformatf("64-byte read of 0x%08h on port %0d without its R beat after %0d cycles",
                            inflight[0].addr, port, hang));
        return;
      end
      vba = (enable && inflight.size() < depth) ? pick_vba(env) : -1;
      if (vba >= 0) begin
        bit [29:0]  addr = block_address(0, vba, 1'($urandom_range(1)), miss_row, $urandom_range(31));
        cou_axi_txn r    = new_read(6'(first_id + next_id), addr, 0);
        next_id = (next_id + 1) % 4;
        track.claimers_on[vba]++;
        env.port[port].submit(r);
        inflight.push_back(r);
      end
      env.wait_cycles(1);
    end
    while (inflight.size() != 0) begin
      retire();
      env.wait_cycles(1);
    end
  endtask
endclass

// One victim and what went ahead of it
class ovd_victim;
  cou_axi_txn t;
  longint     first_beat;
  longint     act_a = -1;
  int         ahead;
  int         claimed;
  int         claimed_run;
endclass

// A row sequence on PC0 began while a 64-byte read to its VBA was waiting
function automatic bit ovd_seq_claimed(cou_row_seq s, ovd_claimer claimers[$]);
  longint cycle = s.act_a / 2;
  foreach (claimers[c]) begin
    ovd_claimer claimer = claimers[c];
    foreach (claimer.reads[i]) begin
      cou_axi_txn r = claimer.reads[i];
      if (r.addr[15:13] == 3'(s.vba) && r.present_cycle <= cycle && r.done_cycle >= cycle) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// =============================================================================
// row_overdue_claims
// =============================================================================
// Port 3 (weight 1) sends one RD_row at a time, the victim, to a VBA of PC0
// that no other request touches. Ports 0 and 1 (weights 8 and 4) stream
// RD_row to the other VBAs of PC0, so the victim is passed by weight and
// becomes overdue after PASS_LIMIT (7) passes. Port 2 (weight 2), and port 3
// while its victim waits, keep 64-byte reads arriving on the VBAs that hold
// queued rows, so that a claimed VBA with a row is on hand at as many choices
// of the row queue as the ports can arrange.
//
// The rows of a claimed VBA go ahead of an overdue row (Courante-HBMC
// microarchitecture, Row back end, Choice of the next sequence), and the
// specification gives no bound for the wait of a RD_row that claims keep
// passing, so none is asserted. The test asserts what the specification does
// give. Every burst completes with data that matches the reference model. No
// claiming 64-byte read waits more than 600 cycles while ports 0 and 1 stream
// rows (interface specification, Quality of service). An overdue row is
// delayed but never held back for good (the microarchitecture section above),
// taken here as a victim that has its last beat within VICTIM_HANG cycles of
// its ARVALID while the claims go on. The worst waits and the claimed
// sequences that began ahead of the victim are reported as figures.
//
// The plusargs PAIR_PCT, CLAIM_DEPTH and MAX_GAP set how often a stream
// adds a second row to a VBA, how many claiming reads each port keeps
// queued and the longest gap before a victim. The test list runs the
// hardest setting found (100, 3 and 0), which holds victims far longer than
// the defaults.
task automatic test_row_overdue_claims(cou_env env);
  localparam int     PHASES       = 4;
  localparam longint SETTLE       = 1500;
  localparam longint VICTIM_HANG  = 20000;
  localparam longint CLAIM_HANG   = 20000;
  localparam int     STREAM_ROW   = 960;
  localparam int     VICTIM_ROW   = 980;
  localparam int     VICTIM_ROWS  = 4;
  localparam int     MISS_ROW     = 990;
  localparam int     VICTIM_PORT  = 3;
  localparam int     VICTIM_ID    = 0;
  int           victims_per_phase = 16;
  int           max_gap           = 300;
  int           pair_pct          = 50;
  int           claim_depth       = 2;
  int           weights[4]        = '{8, 4, 2, 1};
  ovd_tracker   track;
  ovd_claimer   claimer;
  ovd_stream    streams[$];
  ovd_claimer   claimers[$];
  ovd_victim    victims[$];
  cou_row_seq   seqs[$];
  longint       worst_first = 0;
  longint       worst_last = 0;
  longint       sum_first = 0;
  int           worst_index = -1;
  int           most_claimed = 0;
  int           longest_run = 0;
  int           with_claimed = 0;
  longint       claim_worst = 0;
  int           claim_reads = 0;
  int           claim_over = 0;
  longint       row_beats = 0;
  longint       first;
  longint       last;
  longint       submitted;
  bit           ok;
  void'($value$plusargs("VICTIMS=%d", victims_per_phase));
  void'($value$plusargs("MAX_GAP=%d", max_gap));
  void'($value$plusargs("PAIR_PCT=%d", pair_pct));
  void'($value$plusargs("CLAIM_DEPTH=%d", claim_depth));
  test_begin(env, PHASES * (SETTLE + victims_per_phase * (max_gap + VICTIM_HANG / 4)) + 80000);
  wait_ready(env);

  // Weights, refresh at reset settings
  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
  for (int vba = 0; vba < 8; vba++) begin
    for (int r = 0; r < 2; r++) begin
      ext_preload_row(env, 0, vba, STREAM_ROW + r);
      ext_preload_row(env, 0, vba, STREAM_ROW + 10 + r);
    end
    for (int r = 0; r < VICTIM_ROWS; r++) ext_preload_row(env, 0, vba, VICTIM_ROW + r);
    ext_preload_row(env, 0, vba, MISS_ROW);
  end

  // Streams and claimers
  track = new(STREAM_ROW, STREAM_ROW + 11);
  track.streamers = '{0, 1};
  env.add_observer(track);
  for (int p = 0; p < 2; p++) begin
    ovd_stream s = new(p, STREAM_ROW + 10 * p, track);
    s.pair_pct = pair_pct;
    streams.push_back(s);
  end
  claimer       = new(2, MISS_ROW, 0, CLAIM_HANG, track);
  claimer.depth = claim_depth;
  claimers.push_back(claimer);
  claimer        = new(VICTIM_PORT, MISS_ROW, VICTIM_ID + 1, CLAIM_HANG, track);
  claimer.depth  = claim_depth;
  claimer.enable = 0;
  claimers.push_back(claimer);
  track.victim_vba = $urandom_range(7);
  env.info($sformatf("weights %0d/%0d/%0d/%0d, ports 0 and 1 stream RD_row on PC0, ports 2 and 3 claim with up to %0d reads each, %0d victims per phase, gaps up to %0d, pair_pct %0d",
                     weights[0], weights[1], weights[2], weights[3], claim_depth, victims_per_phase, max_gap,
                     pair_pct));
  fork
    track.run(env);
  join_none
  foreach (streams[i]) begin
    automatic ovd_stream s = streams[i];
    fork
      s.run(env);
    join_none
  end
  foreach (claimers[i]) begin
    automatic ovd_claimer c = claimers[i];
    fork
      c.run(env);
    join_none
  end

  // Victims
  first = env.cycle;
  for (int phase = 0; phase < PHASES && env.errors() == 0; phase++) begin
    track.victim_vba = $urandom_range(7);
    env.info($sformatf("phase %0d: victim VBA %0d of PC0", phase, track.victim_vba));
    env.wait_cycles(SETTLE);

    for (int k = 0; k < victims_per_phase; k++) begin
      ovd_victim  v    = new();
      bit [29:0]  base = block_address(0, track.victim_vba, 0, VICTIM_ROW + k % VICTIM_ROWS, 0);
      env.wait_cycles($urandom_range(max_gap));
      while (env.port[VICTIM_PORT].busy() != 0) env.wait_cycles(1);
      v.t = row_read(6'(VICTIM_ID), base);
      track.watch_port  = VICTIM_PORT;
      track.watch_id    = VICTIM_ID;
      track.watch_first = -1;
      submitted = env.cycle;
      env.port[VICTIM_PORT].submit(v.t);
      while (!v.t.accepted && env.cycle - submitted < VICTIM_HANG) env.wait_cycles(1);
      claimers[1].enable = 1;
      ext_wait_done(env, v.t, VICTIM_HANG, ok);
      claimers[1].enable = 0;
      if (!ok) begin
        env.error($sformatf("phase %0d victim %0d: RD_row of 0x%08h (PC0 VBA %0d) without its last R beat after %0d cycles",
                            phase, k, base, track.victim_vba, VICTIM_HANG));
        break;
      end
      v.first_beat = track.watch_first;
      victims.push_back(v);
    end
  end
  last = env.cycle;

  // Stop and drain
  foreach (streams[i]) streams[i].stop = 1;
  foreach (claimers[i]) claimers[i].stop = 1;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("streams and claimers not drained within 40000 cycles of their stop");

  // Sequences ahead of each victim, from its AR handshake to its ACT A
  seqs = env.dram[0].mon.seqs;
  foreach (victims[k]) begin
    ovd_victim  v   = victims[k];
    int         run = 0;
    foreach (seqs[i]) begin
      if (seqs[i].vba == int'(v.t.addr[15:13]) && seqs[i].row == int'(v.t.addr[29:16]) &&
          seqs[i].act_a / 2 >= v.t.accept_cycle && seqs[i].act_a / 2 <= v.t.done_cycle) begin
        v.act_a = seqs[i].act_a / 2;
        break;
      end
    end
    if (v.act_a < 0) begin
      env.error($sformatf("victim %0d: no RD_row sequence of PC0 VBA %0d row %0d seen between its AR handshake and its last beat",
                          k, v.t.addr[15:13], v.t.addr[29:16]));
      continue;
    end
    foreach (seqs[i]) begin
      longint cycle = seqs[i].act_a / 2;
      if (cycle <= v.t.accept_cycle || cycle >= v.act_a) continue;
      v.ahead++;
      if (ovd_seq_claimed(seqs[i], claimers)) begin
        v.claimed++;
        run++;
      end else begin
        run = 0;
      end
    end
    v.claimed_run = run;
  end

  // Figures
  foreach (victims[k]) begin
    ovd_victim v = victims[k];
    longint    to_first = v.first_beat - v.t.present_cycle;
    longint    to_last  = v.t.done_cycle - v.t.present_cycle;
    if (v.first_beat < 0) begin
      env.error($sformatf("victim %0d: no first R beat recorded", k));
      continue;
    end
    sum_first += to_first;
    if (to_first > worst_first) begin
      worst_first = to_first;
      worst_index = k;
    end
    if (to_last > worst_last) worst_last = to_last;
    if (v.claimed > most_claimed) most_claimed = v.claimed;
    if (v.claimed_run > longest_run) longest_run = v.claimed_run;
    if (v.claimed != 0) with_claimed++;
  end
  foreach (claimers[c]) begin
    claimer = claimers[c];
    foreach (claimer.reads[i]) begin
      longint wait_cycles = row_read_wait(claimer.reads[i]);
      if (wait_cycles > claim_worst) claim_worst = wait_cycles;
      if (wait_cycles > ROW_READ_BOUND) claim_over++;
      claim_reads++;
    end
  end
  $display("ROW_OVERDUE_CLAIMS RD_row victims on port 3 (weight 1) beside rows of weights 8 and 4 and claiming 64-byte reads: worst %0d cycles from ARVALID to the first R beat and %0d to RLAST, mean %0d to the first beat over %0d victims and %0d cycles; most sequences on claimed VBAs started ahead of one victim %0d, longest unbroken run of them just before a victim's ACT A %0d, %0d victims passed by at least one",
           worst_first, worst_last, (victims.size() == 0) ? 0 : sum_first / victims.size(), victims.size(),
           last - first, most_claimed, longest_run, with_claimed);
  if (worst_index >= 0) begin
    ovd_victim v = victims[worst_index];
    env.info($sformatf("worst victim 0x%08h: AR handshake at +%0d, ACT A at +%0d, %0d sequences started ahead of it, %0d of them on VBAs with a 64-byte read waiting, %0d of those unbroken before its ACT A",
                       v.t.addr, v.t.accept_cycle - v.t.present_cycle, v.act_a - v.t.present_cycle, v.ahead,
                       v.claimed, v.claimed_run));
  end
  env.info($sformatf("64-byte claiming reads: %0d, worst %0d cycles from ARVALID; RD_row streamed: port 0 %0d, port 1 %0d",
                     claim_reads, claim_worst, streams[0].bursts, streams[1].bursts));

  if (claim_over != 0)
    env.error($sformatf("%0d of %0d claiming 64-byte reads waited over %0d cycles from ARVALID to the R beat, worst %0d",
                        claim_over, claim_reads, ROW_READ_BOUND, claim_worst));

  test_finish(env);
  expect_at_least(env, "victims measured", PHASES * victims_per_phase, victims.size());
  expect_at_least(env, "victims with a sequence of a claimed VBA started ahead of them", 1, with_claimed);
  row_beats = 64 * (streams[0].bursts + streams[1].bursts + victims.size());
  expect_at_least(env, "R beats checked by the scoreboard", row_beats + claim_reads, test_sb.beats_checked);
endtask
