// =============================================================================
// cou_scoreboard_outcomes.svh : admission-order outcomes of the tracked blocks
// =============================================================================

// =============================================================================
// Outcome search, under the scoreboard's observer callbacks
// =============================================================================
virtual class cou_sb_outcomes extends cou_axi_observer;

  localparam int STATE_LIMIT = 16384;

  // Outcomes that track read admissions are given up sooner, because each
  // read in flight multiplies them and the search is repeated at every beat
  localparam int READ_STATE_LIMIT = 2048;

  cou_ref_model ref_model;
  cou_sb_block  blocks[int unsigned];

  // Block and read values held by outcomes, by index, with the results of
  // applying a write or a read to a block value
  cou_ref_value block_values[$];
  int           block_indices[string];
  int           write_results[string];
  cou_ref_read  read_values[$];
  int           read_indices[string];
  int           read_results[int];

  // Counts
  int           degraded;
  int           fallen_back;

  // ===========================================================================
  // Block tracking
  // ===========================================================================
  function cou_sb_block track(int unsigned block);
    cou_sb_block b;
    cou_sb_state s;
    if (blocks.exists(block)) return blocks[block];
    b = new();
    b.block      = block;
    b.used_slots = '0;
    s = new();
    s.applied = '0;
    set_state_value(s, ref_model.block_value(block));
    b.states.push_back(s);
    blocks[block] = b;
    return b;
  endfunction

  function bit applicable(cou_sb_block b, cou_sb_state s, cou_sb_write w);
    if (s.applied[w.slot]) return 1'b0;
    foreach (b.writes[i]) begin
      cou_sb_write o = b.writes[i];
      if (o.port == w.port && o.seq < w.seq && !s.applied[o.slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Value tables
  // ===========================================================================
  function void set_state_value(cou_sb_state s, cou_ref_value v);
    string k = v.key();
    if (!block_indices.exists(k)) begin
      block_indices[k] = block_values.size();
      block_values.push_back(v);
    end
    s.value_index = block_indices[k];
    s.value       = block_values[s.value_index];
  endfunction

  function void apply_to(cou_sb_block b, cou_sb_state s, cou_sb_write w);
    string k = $sformatf("%0d_%0d_%0d", s.value_index, w.uid, ref_model.ecc_en);
    if (!write_results.exists(k)) begin
      cou_sb_state n = new();
      set_state_value(n, ref_model.apply_write(b.block, s.value, w.strb, w.data));
      write_results[k] = n.value_index;
    end
    s.value_index = write_results[k];
    s.value       = block_values[s.value_index];
  endfunction

  function int read_index(cou_ref_read c);
    string k = cou_sb_read::read_key(c);
    if (!read_indices.exists(k)) begin
      read_indices[k] = read_values.size();
      read_values.push_back(c);
    end
    return read_indices[k];
  endfunction

  // The ECC enable is part of the key, because it decides what a read returns
  function int read_of(cou_sb_block b, cou_sb_state s);
    int k = 2 * s.value_index + ref_model.ecc_en;
    if (!read_results.exists(k)) begin
      read_results[k] = read_index(ref_model.expect_read(b.block, s.value));
    end
    return read_results[k];
  endfunction

  function void clear_tables();
    block_values.delete();
    block_indices.delete();
    write_results.delete();
    read_values.delete();
    read_indices.delete();
    read_results.delete();
  endfunction

  function bit settled(cou_sb_block b, cou_sb_state s);
    foreach (b.writes[i]) begin
      if (!s.applied[b.writes[i].slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A read is admitted after every open read of its port to the block with
  // an earlier AR, because a port's pieces to a pseudo-channel are admitted
  // in AR order. A row read takes its place in the order when its sequence
  // is chosen, not at admission, so a later column read of its port may
  // take its place first, but only one of another ID. A column read waits
  // for the start of every older read of its ID, and once the row has
  // started it is served after the row's last column command.
  static function bit passes(cou_sb_read o, cou_sb_read r);
    return o.row && !r.row && o.id != r.id;
  endfunction

  function bit admissible(cou_sb_block b, cou_sb_state s, cou_sb_read r);
    if (s.got.exists(r.serial)) return 1'b0;
    foreach (b.reads[i]) begin
      cou_sb_read o = b.reads[i];
      if (o.port == r.port && o.serial < r.serial && !s.got.exists(o.serial) && !passes(o, r)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Every state reachable by admitting more of the writes and reads in flight
  function void closure(cou_sb_block b, ref cou_sb_state result[$]);
    if (!b.loose && b.reads.size() > 0) begin
      if (explore(b, 1'b1, result)) return;
      loosen(b);
      write_closure(b, result);
      foreach (b.reads[i]) begin
        foreach (result[j]) b.reads[i].add(read_values[read_of(b, result[j])]);
      end
      return;
    end
    write_closure(b, result);
  endfunction

  function void write_closure(cou_sb_block b, ref cou_sb_state result[$]);
    if (explore(b, 1'b0, result)) return;
    degrade(b);
    result = b.states;
  endfunction

  // Breadth-first search over admissions, given up past STATE_LIMIT outcomes
  function bit explore(cou_sb_block b, bit with_reads, ref cou_sb_state result[$]);
    int          limit = with_reads ? READ_STATE_LIMIT : STATE_LIMIT;
    bit          seen[string];
    cou_sb_state work[$];
    result.delete();
    foreach (b.states[i]) begin
      string k = b.states[i].key();
      if (!seen.exists(k)) begin
        seen[k] = 1'b1;
        work.push_back(b.states[i]);
        result.push_back(b.states[i]);
      end
    end
    while (work.size() > 0) begin
      cou_sb_state s = work.pop_front();
      cou_sb_state next[$];
      foreach (b.writes[i]) begin
        cou_sb_write w = b.writes[i];
        if (applicable(b, s, w)) begin
          cou_sb_state n = s.copy();
          n.applied[w.slot] = 1'b1;
          apply_to(b, n, w);
          next.push_back(n);
        end
      end
      // Reads branch only while a write can still come after them. Once
      // every write is applied, a read takes the block value whenever it is
      // admitted, and settle_read takes it from the outcome itself. This keeps
      // reads without writes beside them from multiplying the outcomes.
      if (with_reads && next.size() > 0) begin
        int here = -1;
        foreach (b.reads[i]) begin
          if (admissible(b, s, b.reads[i])) begin
            cou_sb_state n = s.copy();
            if (here < 0) here = read_of(b, s);
            n.got[b.reads[i].serial] = here;
            next.push_back(n);
          end
        end
      end
      foreach (next[i]) begin
        string k = next[i].key();
        if (!seen.exists(k)) begin
          seen[k] = 1'b1;
          work.push_back(next[i]);
          result.push_back(next[i]);
        end
      end
      if (result.size() > limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stop tracking read admissions on a block with too many outcomes. Each
  // open read keeps the values it was already admitted with in some outcome,
  // and the caller adds every value the writes in flight can still make. Its
  // data is then checked against these alone, as for a read with no other
  // read beside it, until the last open read of the block has retired.
  function void loosen(cou_sb_block b);
    bit          seen[string];
    cou_sb_state kept[$];
    foreach (b.reads[i]) begin
      foreach (b.states[j]) begin
        if (b.states[j].got.exists(b.reads[i].serial)) begin
          b.reads[i].add(read_values[b.states[j].got[b.reads[i].serial]]);
        end
      end
    end
    foreach (b.states[j]) begin
      cou_sb_state n = b.states[j].copy();
      string       k;
      n.got.delete();
      k = n.key();
      if (!seen.exists(k)) begin
        seen[k] = 1'b1;
        kept.push_back(n);
      end
    end
    b.states = kept;
    b.loose  = 1'b1;
    fallen_back++;
    $display("NOTE scoreboard: block 0x%08h has over %0d outcomes with its reads, reads in flight now checked one by one",
             ref_model.block_addr(b.block), READ_STATE_LIMIT);
  endfunction

  // Fall back to a single state that covers every outcome. Bytes that differ
  // between the states, and every word a write in flight touches, become
  // unknown. The writes in flight are marked applied in it, because one may
  // already be in the DRAM and re-applying it later could hide a younger
  // write that has since taken its B.
  function void degrade(cou_sb_block b);
    cou_sb_state s = new();
    s.applied = '0;
    s.value   = b.states[0].value.copy();
    foreach (b.states[i]) begin
      for (int k = 0; k < 64; k++) begin
        if (b.states[i].value.data[8*k +: 8] != s.value.data[8*k +: 8]) s.value.unknown[k] = 1'b1;
        if (b.states[i].value.unknown[k]) s.value.unknown[k] = 1'b1;
      end
      s.value.error |= b.states[i].value.error;
    end
    foreach (b.writes[i]) begin
      s.applied[b.writes[i].slot] = 1'b1;
      for (int w = 0; w < 8; w++) begin
        if (b.writes[i].strb[8*w +: 8] != '0) s.value.unknown[8*w +: 8] = '1;
      end
    end
    set_state_value(s, s.value);
    if (b.writes.size() > 0) begin
      degraded++;
      $display("NOTE scoreboard: block 0x%08h has over %0d write orders, bytes of its writes in flight now unchecked",
               ref_model.block_addr(b.block), STATE_LIMIT);
    end
    b.states.delete();
    b.states.push_back(s);
  endfunction

  // Add every value the block can take to each open read, once it is loose
  function void widen_reads(cou_sb_block b);
    cou_sb_state all[$];
    if (!b.loose || b.reads.size() == 0) return;
    closure(b, all);
    foreach (b.reads[i]) begin
      foreach (all[j]) b.reads[i].add(read_values[read_of(b, all[j])]);
    end
  endfunction

  // A B was received: the write is admitted in every outcome
  function void force_write(cou_sb_write w);
    cou_sb_block b = blocks[w.block];
    cou_sb_state all[$];
    bit          seen[string];
    bit          any;
    closure(b, all);
    foreach (all[i]) any |= all[i].applied[w.slot];
    b.states.delete();
    foreach (all[i]) begin
      if (all[i].applied[w.slot] || !any) begin
        string k;
        all[i].applied[w.slot] = 1'b0;
        k = all[i].key();
        if (!seen.exists(k)) begin
          seen[k] = 1'b1;
          b.states.push_back(all[i]);
        end
      end
    end
    foreach (b.writes[i]) begin
      if (b.writes[i] == w) begin
        b.writes.delete(i);
        break;
      end
    end
    b.used_slots[w.slot] = 1'b0;
    release_block(b);
  endfunction

  function void release_block(cou_sb_block b);
    if (b.writes.size() == 0 && b.reads.size() == 0 && b.states.size() == 1) begin
      ref_model.set_block(b.block, b.states[0].value);
      blocks.delete(b.block);
    end
    if (blocks.size() == 0) clear_tables();
  endfunction

  function int alloc_slot(cou_sb_block b);
    for (int i = 0; i < 64; i++) begin
      if (!b.used_slots[i]) begin
        b.used_slots[i] = 1'b1;
        return i;
      end
    end
    return -1;
  endfunction

endclass
