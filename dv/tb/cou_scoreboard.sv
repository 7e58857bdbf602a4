// =============================================================================
// cou_scoreboard.sv : AXI response checker against the reference model
// =============================================================================

`include "cou_scoreboard_items.svh"
`include "cou_scoreboard_outcomes.svh"

// =============================================================================
// Scoreboard
// =============================================================================
class cou_scoreboard extends cou_sb_outcomes;

  localparam int NUM_PORTS   = 4;
  localparam int NUM_IDS     = 64;

  cou_env       env;

  // Cycle of the last B per block. A core reset loses writes that have their
  // B but have not reached the DRAM, and queued writes drain within this
  // window once reads stop, so a block answered more recently is undefined.
  longint       last_b[int unsigned];
  longint       drain_window = 3000;
  cou_sb_burst  rd_queue[NUM_PORTS][NUM_IDS][$];
  cou_sb_burst  wr_queue[NUM_PORTS][NUM_IDS][$];
  cou_sb_burst  rd_active[NUM_PORTS];
  longint       wr_seq[NUM_PORTS];
  int           read_serial;
  int           write_serial;

  // Counts
  int           errors;
  int           beats_checked;
  int           bursts_read;
  int           bursts_written;
  int           slverr_reads;
  int           slverr_writes;
  int           open_reads;
  int           ordered_reads;
  int           narrowed;
  int           verbose;

  function new(cou_ref_model ref_model, cou_env env);
    this.ref_model = ref_model;
    this.env       = env;
    if (!$value$plusargs("SB_VERBOSE=%d", verbose)) verbose = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (env != null) env.error({"scoreboard: ", msg});
    else $display("ERROR scoreboard: %s", msg);
  endfunction

  function void trace(string what, int port, cou_axi_txn txn, bit error, longint cycle);
    string note = "";
    if (error) note = " SLVERR";
    $display("[%0d] sb: %s port %0d id %0d addr 0x%08h len %0d size %0d burst %0d user %0d%s", cycle,
             what, port, txn.id, txn.addr, txn.len, txn.size, txn.burst, txn.user, note);
  endfunction

  // ===========================================================================
  // Observer callbacks
  // ===========================================================================
  virtual function void aw_accepted(int port, cou_axi_txn txn, longint cycle);
    cou_sb_burst sb = new();
    sb.txn     = txn;
    sb.decoded = ref_model.decode(port, 1'b1, txn.addr, txn.len, txn.size, txn.burst, txn.user,
                                  txn.data, txn.strb);
    sb.beat    = 0;
    sb.w_done  = 1'b0;
    if (!sb.decoded.slverr()) begin
      foreach (sb.decoded.pieces[i]) begin
        cou_ref_piece p = sb.decoded.pieces[i];
        cou_sb_block  b = track(p.block);
        cou_sb_write  w = new();
        w.block = p.block;
        w.slot  = alloc_slot(b);
        w.port  = port;
        w.uid   = write_serial++;
        w.seq   = wr_seq[port]++;
        w.strb  = p.strb;
        w.data  = p.data;
        if (w.slot < 0) begin
          fail($sformatf("port %0d: more than 64 write pieces in flight to block 0x%08h", port,
                         ref_model.block_addr(p.block)));
          continue;
        end
        b.writes.push_back(w);
        sb.writes.push_back(w);
        widen_reads(b);
      end
    end
    wr_queue[port][txn.id].push_back(sb);
    if (verbose > 0) trace("AW", port, txn, sb.decoded.slverr(), cycle);
  endfunction

  virtual function void w_done(int port, cou_axi_txn txn, longint cycle);
    for (int id = 0; id < NUM_IDS; id++) begin
      foreach (wr_queue[port][id][i]) begin
        if (wr_queue[port][id][i].txn == txn) begin
          wr_queue[port][id][i].w_done       = 1'b1;
          wr_queue[port][id][i].w_done_cycle = cycle;
          return;
        end
      end
    end
    fail($sformatf("port %0d: WLAST of a write that has no accepted AW (id %0d addr 0x%08h)", port,
                   txn.id, txn.addr));
  endfunction

  // A write can take a B once its WLAST has been accepted, and only with its
  // own response. The B of an ID must fit the oldest write of that ID; one
  // that fits only a younger write is reported as out of AW order. Two OKAY
  // writes of one ID whose WLASTs are both in look the same at the port, so
  // their order is checked through the reads that follow each B.
  function bit b_fits(cou_sb_burst sb, bit [1:0] resp, longint cycle);
    bit [1:0] expected = sb.decoded.slverr() ? 2'b10 : 2'b00;
    return sb.w_done && cycle > sb.w_done_cycle && resp == expected;
  endfunction

  virtual function void b_received(int port, bit [5:0] id, bit [1:0] resp, longint cycle);
    cou_sb_burst sb;
    bit [1:0]    expected;
    int          fits = -1;
    if (wr_queue[port][id].size() == 0) begin
      fail($sformatf("port %0d: B id %0d with no write outstanding on that ID", port, id));
      return;
    end
    foreach (wr_queue[port][id][i]) begin
      if (fits < 0 && b_fits(wr_queue[port][id][i], resp, cycle)) fits = i;
    end
    sb = wr_queue[port][id].pop_front();
    expected = sb.decoded.slverr() ? 2'b10 : 2'b00;
    if (fits > 0) begin
      cou_sb_burst younger = wr_queue[port][id][fits - 1];
      fail($sformatf("port %0d: B id %0d resp %0d at cycle %0d out of AW order: it fits the write %0d places behind the oldest of the ID (addr 0x%08h), not the oldest (addr 0x%08h, expected resp %0d, WLAST %s)",
                     port, id, resp, cycle, fits, younger.txn.addr, sb.txn.addr, expected,
                     sb.w_done ? $sformatf("at cycle %0d", sb.w_done_cycle) : "not yet accepted"));
    end else begin
      if (resp != expected) begin
        fail($sformatf("port %0d: BRESP of write id %0d addr 0x%08h len %0d: expected %0d, seen %0d",
                       port, id, sb.txn.addr, sb.txn.len, expected, resp));
      end
      if (!sb.w_done || cycle <= sb.w_done_cycle) begin
        fail($sformatf("port %0d: B of write id %0d addr 0x%08h at cycle %0d before its WLAST", port,
                       id, sb.txn.addr, cycle));
      end
    end
    if (resp == 2'b10) slverr_writes++;
    if (verbose > 0) trace("B ", port, sb.txn, resp == 2'b10, cycle);
    foreach (sb.writes[i]) force_write(sb.writes[i]);
    if (!sb.decoded.slverr()) begin
      foreach (sb.decoded.pieces[i]) last_b[sb.decoded.pieces[i].block] = cycle;
    end
    bursts_written++;
  endfunction

  virtual function void ar_accepted(int port, cou_axi_txn txn, longint cycle);
    cou_sb_burst sb = new();
    bit [511:0]  no_data[$];
    bit [63:0]   no_strb[$];
    sb.txn     = txn;
    sb.decoded = ref_model.decode(port, 1'b0, txn.addr, txn.len, txn.size, txn.burst, txn.user,
                                  no_data, no_strb);
    sb.beat    = 0;
    if (!sb.decoded.slverr()) begin
      foreach (sb.decoded.pieces[i]) begin
        cou_sb_block b = track(sb.decoded.pieces[i].block);
        cou_sb_read  r = new();
        r.block  = b.block;
        r.port   = port;
        r.id     = txn.id;
        r.serial = read_serial++;
        r.row    = sb.decoded.row;
        r.seen   = 1'b0;
        if (b.loose) begin
          cou_sb_state all[$];
          closure(b, all);
          foreach (all[j]) r.add(read_values[read_of(b, all[j])]);
        end
        b.reads.push_back(r);
        sb.reads.push_back(r);
        open_reads++;
      end
    end
    rd_queue[port][txn.id].push_back(sb);
    if (verbose > 0) trace("AR", port, txn, sb.decoded.slverr(), cycle);
  endfunction

  virtual function void r_received(int port, bit [5:0] id, bit [511:0] data, bit [1:0] resp,
                                   bit last, longint cycle);
    cou_sb_burst sb;
    bit          expect_last;
    if (rd_active[port] != null && rd_active[port].txn.id != id) begin
      fail($sformatf("port %0d: R id %0d interleaved into the burst of id %0d (beat %0d of %0d)",
                     port, id, rd_active[port].txn.id, rd_active[port].beat,
                     rd_active[port].txn.len + 1));
    end
    if (rd_queue[port][id].size() == 0) begin
      fail($sformatf("port %0d: R beat id %0d with no read outstanding on that ID", port, id));
      return;
    end
    sb = rd_queue[port][id][0];
    rd_active[port] = sb;
    expect_last = (sb.beat == sb.txn.len);
    if (last != expect_last) begin
      fail($sformatf("port %0d: RLAST of read id %0d addr 0x%08h beat %0d of %0d: expected %0d, seen %0d",
                     port, id, sb.txn.addr, sb.beat, sb.txn.len + 1, expect_last, last));
    end
    if (verbose > 1 || (verbose > 0 && sb.beat == 0)) trace("R ", port, sb.txn, resp == 2'b10, cycle);
    check_beat(port, sb, data, resp, cycle);
    beats_checked++;
    sb.beat++;
    if (expect_last || last) begin
      void'(rd_queue[port][id].pop_front());
      rd_active[port] = null;
      bursts_read++;
    end
  endfunction

  function void check_beat(int port, cou_sb_burst sb, bit [511:0] data, bit [1:0] resp,
                           longint cycle);
    cou_sb_read  r;
    cou_sb_block b;
    int          piece;
    if (sb.decoded.slverr()) begin
      if (resp != 2'b10 || data != '0) begin
        fail($sformatf("port %0d: read id %0d addr 0x%08h beat %0d outside or illegal: expected SLVERR with zero data, seen resp %0d data %s",
                       port, sb.txn.id, sb.txn.addr, sb.beat, resp, short_hex(data)));
      end
      if (sb.beat == 0) slverr_reads++;
      return;
    end

    piece = sb.decoded.beat_piece[sb.beat];
    r = sb.reads[piece];
    if (r.seen) begin
      if (data != r.seen_data || resp != r.seen_resp) begin
        fail($sformatf("port %0d: read id %0d addr 0x%08h beat %0d differs from the earlier beat of its 64-byte piece: expected %s resp %0d, seen %s resp %0d",
                       port, sb.txn.id, sb.txn.addr, sb.beat, short_hex(r.seen_data), r.seen_resp,
                       short_hex(data), resp));
      end
      return;
    end

    r.seen      = 1'b1;
    r.seen_data = data;
    r.seen_resp = resp;
    open_reads--;
    b = blocks[r.block];
    settle_read(port, sb, b, r, data, resp);

    // Retire the read from its block
    foreach (b.reads[i]) begin
      if (b.reads[i] == r) begin
        b.reads.delete(i);
        break;
      end
    end
    if (b.reads.size() == 0) b.loose = 1'b0;
    release_block(b);
  endfunction

  // The outcomes kept are those in which the read was admitted with the value
  // returned. Every other open read of the block is checked against the same
  // outcomes, so two reads in flight must fit one admission order between
  // them and the writes, and a port's later read never sees an older value
  // than its earlier one. A read whose AR follows this beat starts from the
  // kept outcomes, so it sees at least what this read saw.
  function void settle_read(int port, cou_sb_burst sb, cou_sb_block b, cou_sb_read r,
                            bit [511:0] data, bit [1:0] resp);
    cou_sb_state all[$];
    cou_sb_state kept[$];
    cou_ref_read legal[$];
    bit          listed[int];
    bit          seen[string];

    // One value and nothing to order
    if (!b.loose && b.writes.size() == 0 && b.states.size() == 1 &&
        b.states[0].got.size() == 0) begin
      if (cou_sb_read::accepts(read_values[read_of(b, b.states[0])], data, resp)) return;
      all = b.states;
    end else if (!b.loose) begin
      closure(b, all);
    end

    // Loose block, before or after this search
    if (b.loose) begin
      bit match = 1'b0;
      foreach (r.candidates[k]) begin
        legal.push_back(r.candidates[k]);
        match |= cou_sb_read::accepts(r.candidates[k], data, resp);
      end
      if (legal.size() > 1) ordered_reads++;
      if (!match) report_read(port, sb, r, legal, data, resp);
      return;
    end

    // An outcome with every write applied admits the read, and the earlier
    // reads of its port that it has not admitted yet, at the block value
    foreach (all[i]) begin
      cou_sb_state s = all[i];
      int          index;
      if (s.got.exists(r.serial)) begin
        index = s.got[r.serial];
      end else if (settled(b, s)) begin
        index = read_of(b, s);
        s     = s.copy();
        foreach (b.reads[j]) begin
          cou_sb_read o = b.reads[j];
          if (o.port == r.port && o.serial <= r.serial && !s.got.exists(o.serial)
              && !passes(o, r)) begin
            s.got[o.serial] = index;
          end
        end
      end else begin
        continue;
      end
      if (!listed.exists(index)) begin
        listed[index] = 1'b1;
        legal.push_back(read_values[index]);
      end
      if (cou_sb_read::accepts(read_values[index], data, resp)) kept.push_back(s);
    end
    if (legal.size() > 1) ordered_reads++;

    // Go on from every outcome after a mismatch, so one error is not repeated
    if (kept.size() == 0) begin
      report_read(port, sb, r, legal, data, resp);
      kept = all;
    end else if (kept.size() < all.size()) begin
      narrowed++;
    end

    b.states.delete();
    foreach (kept[i]) begin
      cou_sb_state n = kept[i].copy();
      string       k;
      n.got.delete(r.serial);
      k = n.key();
      if (!seen.exists(k)) begin
        seen[k] = 1'b1;
        b.states.push_back(n);
      end
    end
  endfunction

  function void report_read(int port, cou_sb_burst sb, cou_sb_read r, cou_ref_read legal[$],
                            bit [511:0] data, bit [1:0] resp);
    string exp = "";
    foreach (legal[i]) begin
      if (i < 3) begin
        string note = "";
        if (legal[i].checked != '1) note = " (unknown bytes unchecked)";
        exp = {exp, $sformatf("\n    expected %s resp %0d%s", short_hex(legal[i].data),
                              legal[i].slverr ? 2 : 0, note)};
      end
    end
    fail($sformatf("port %0d: read id %0d addr 0x%08h beat %0d block 0x%08h: data or resp matches none of %0d legal outcomes beside the block's other reads, seen %s resp %0d%s",
                   port, sb.txn.id, sb.txn.addr, sb.beat, ref_model.block_addr(r.block),
                   legal.size(), short_hex(data), resp, exp));
  endfunction

  virtual function void core_reset(longint cycle);
    int unsigned keys[$];
    bit          recent[int unsigned];
    foreach (last_b[k]) begin
      if (cycle - last_b[k] < drain_window) recent[k] = 1'b1;
    end
    last_b.delete();
    foreach (recent[k]) begin
      if (!blocks.exists(k)) ref_model.forget_block(k);
    end
    foreach (blocks[k]) keys.push_back(k);
    foreach (keys[i]) begin
      cou_sb_block b = blocks[keys[i]];
      if (b.writes.size() > 0 || recent.exists(b.block)) begin
        ref_model.forget_block(b.block);
      end else begin
        if (b.states.size() > 1) degrade(b);
        ref_model.set_block(b.block, b.states[0].value);
      end
    end
    blocks.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        rd_queue[p][id].delete();
        wr_queue[p][id].delete();
      end
      rd_active[p] = null;
    end
    open_reads = 0;
    clear_tables();
    ref_model.config_reset();
  endfunction

  // ===========================================================================
  // Queries for tests
  // ===========================================================================
  function int outstanding();
    int n = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        n += rd_queue[p][id].size() + wr_queue[p][id].size();
      end
    end
    return n;
  endfunction

  // Nothing may be left waiting for a response at the end of a test
  virtual function void final_check();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        foreach (rd_queue[p][id][i]) begin
          fail($sformatf("port %0d: read id %0d addr 0x%08h len %0d never completed (%0d of %0d beats)",
                         p, id, rd_queue[p][id][i].txn.addr, rd_queue[p][id][i].txn.len,
                         rd_queue[p][id][i].beat, rd_queue[p][id][i].txn.len + 1));
        end
        foreach (wr_queue[p][id][i]) begin
          fail($sformatf("port %0d: write id %0d addr 0x%08h len %0d never got its B", p, id,
                         wr_queue[p][id][i].txn.addr, wr_queue[p][id][i].txn.len));
        end
      end
    end
    $display("scoreboard: %0d R beats checked, %0d read and %0d write bursts, %0d SLVERR reads, %0d SLVERR writes, %0d reads with several legal values, %0d outcome sets narrowed by a read, %0d fallbacks to reads checked one by one, %0d degraded blocks, %0d errors",
             beats_checked, bursts_read, bursts_written, slverr_reads, slverr_writes, ordered_reads,
             narrowed, fallen_back, degraded, errors);
  endfunction

  // Value a quiet block holds, for direct checks against the device model
  function bit expected_block(bit [29:0] addr, output cou_ref_value v);
    int unsigned block = addr >> 6;
    if (blocks.exists(block)) begin
      cou_sb_block b = blocks[block];
      if (b.writes.size() > 0) return 1'b0;
      foreach (b.states[i]) begin
        if (b.states[i].value.key() != b.states[0].value.key()) return 1'b0;
      end
      v = b.states[0].value.copy();
      return 1'b1;
    end
    v = ref_model.block_value(block);
    return 1'b1;
  endfunction

  // Replace the value of a quiet block, for errors made outside the AXI ports
  function bit set_value(bit [29:0] addr, cou_ref_value v);
    int unsigned block = addr >> 6;
    if (blocks.exists(block)) return 1'b0;
    ref_model.set_block(block, v);
    return 1'b1;
  endfunction

  // Stored bit errors made in the device behind the controller
  function bit add_error(bit [29:0] addr, bit [575:0] pattern);
    cou_ref_value v;
    if (!expected_block(addr, v)) return 1'b0;
    v.error ^= pattern;
    return set_value(addr, v);
  endfunction

  static function string short_hex(bit [511:0] data);
    return $sformatf("%h", data);
  endfunction

endclass
