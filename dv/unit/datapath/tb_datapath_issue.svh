// =============================================================================
// tb_datapath_issue.svh : command issue and expected write and read results
// =============================================================================

  // ===========================================================================
  // Command issue
  // ===========================================================================
  function automatic bit pick_phase();
    bit phase;
    phase = 1'($urandom_range(1));
    // Column commands are at least 2 tCK apart
    if (last_cmd_cycle == cyc - 1 && last_cmd_phase) begin
      phase = 1'b1;
    end
    last_cmd_cycle = cyc;
    last_cmd_phase = phase;
    return phase;
  endfunction

  task automatic issue_write(int index);
    write_op_t   op;
    launch_exp_t exp;
    axi_data_t   merged;
    int          tck;
    op = write_ops[index];
    write_ops.delete(index);

    wr_issue_valid     = 1'b1;
    wr_issue_phase     = pick_phase();
    wr_issue_tag       = '0;
    wr_issue_tag.slot  = wb_slot_t'(op.slot);
    wr_issue_tag.src   = req_id_t'(op.req);
    wr_issue_tag.merge = op.merge;
    wr_issue_tag.rmw   = rmw_idx_t'(op.rmw);
    for (int w = 0; w < NUM_WORDS; w++) begin
      wr_issue_tag.word_en[w] = (slot_strb[op.slot][8*w+:8] != 8'h00);
    end

    tck        = 2 * cyc + int'(wr_issue_phase) + cfg_wl;
    exp.cycle  = tck / 2 + 1;
    exp.phase  = 1'(tck % 2);
    exp.block  = op.block;
    exp.merge  = op.merge;
    exp.rmw    = op.rmw;
    exp.poison = '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (slot_strb[op.slot][b] || !op.merge) begin
        merged[8*b+:8] = slot_data[op.slot][8*b+:8];
      end else begin
        merged[8*b+:8] = rmw_exp_data[op.rmw][8*b+:8];
      end
    end
    exp.data = secded_ref::encode_burst(merged);
    for (int w = 0; w < NUM_WORDS; w++) begin
      logic [7:0] strobes;
      strobes     = slot_strb[op.slot][8*w+:8];
      exp.mask[w] = (strobes == 8'h00);
      if (strobes != 8'h00 && strobes != 8'hFF) begin
        n_partial_words++;
        if (cfg_ecc && op.merge && rmw_exp_bad[op.rmw][w]) begin
          exp.data[CODE_W*w+WORD_W+:CHECK_W] ^= 8'h03;
          exp.poison[w] = 1'b1;
          n_poison_written++;
        end
      end
    end
    if (op.merge) n_merges++;
    n_writes++;
    launch_exp.push_back(exp);
    free_exp.push_back(op.slot);
  endtask

  function automatic void issue_read(rtag_kind_e kind, int block, int rmw, bit inject);
    read_exp_t exp;
    phy_data_t raw;
    int        c;
    int        p;
    int        latest;
    int        late_lane;
    int        extra;
    int        release_at;

    rd_issue_valid    = 1'b1;
    p                 = int'(pick_phase());
    rd_issue_tag      = '0;
    rd_issue_tag.kind = kind;
    rd_issue_tag.src  = req_id_t'($urandom_range(NUM_PORTS - 1));
    rd_issue_tag.slot = rb_slot_t'($urandom_range(RB_SLOTS - 1));
    rd_issue_tag.rmw  = rmw_idx_t'(rmw);
    rd_issue_tag.bank = blk_bank[block];
    rd_issue_tag.row  = blk_row[block];
    rd_issue_tag.col  = blk_col[block];

    c                 = cyc + 1;
    exp.kind          = kind;
    exp.block         = block;
    exp.src           = int'(rd_issue_tag.src);
    exp.slot          = int'(rd_issue_tag.slot);
    exp.rmw           = rmw;
    exp.cmd_cycle     = c;

    // Injected errors on the returned copy only
    raw               = mem[block];
    for (int w = 0; w < NUM_WORDS; w++) begin
      if (inject && chance(pct_err)) begin
        int a;
        int b;
        a = $urandom_range(CODE_W - 1);
        raw[CODE_W*w+a] = ~raw[CODE_W*w+a];
        if (chance(pct_double)) begin
          b = $urandom_range(CODE_W - 2);
          if (b >= a) b++;
          raw[CODE_W*w+b] = ~raw[CODE_W*w+b];
        end
      end
    end

    // Lane arrivals, kept in order on each lane
    late_lane = (inject && chance(pct_gate)) ? $urandom_range(NUM_LANES - 1) : -1;
    latest    = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_beat_t beat;
      int         arrival;
      arrival = c + (p + cfg_rl) / 2 + 2 + cfg_skew[l];
      if (l == late_lane) begin
        // From one cycle before the gate deadline to a few cycles after it
        extra = cfg_rd_lat + GATE_SLACK - 1 - (arrival - c) + $urandom_range(7);
        if (gate_edge) extra = cfg_rd_lat + GATE_SLACK - (arrival - c) + $urandom_range(1);
        arrival = arrival + extra;
      end
      if (arrival <= lane_last[l]) begin
        arrival = lane_last[l] + 1;
      end
      // Lane lands in the release cycle of the read before, whose own lane
      // came a cycle earlier and is still at the input
      if (lane_last[l] == last_release - 1 && arrival == last_release) n_restaged++;
      lane_last[l] = arrival;
      if (arrival - c > latest) latest = arrival - c;
      beat.cycle = arrival;
      for (int w = 0; w < NUM_WORDS; w++) begin
        beat.data[8*w+:8] = raw[CODE_W*w+8*l+:8];
      end
      lane_queue[l].push_back(beat);
    end
    exp.gate   = (latest > cfg_rd_lat + GATE_SLACK);

    // Release at RD_LAT, at the last lane, or at the gate deadline
    release_at = c + cfg_rd_lat;
    if (exp.gate) release_at = c + cfg_rd_lat + GATE_SLACK;
    else if (c + latest > release_at) release_at = c + latest;
    if (release_at <= last_release) release_at = last_release + 1;
    else if (latest == cfg_rd_lat) n_at_lat++;
    else if (latest < cfg_rd_lat) n_before_lat++;
    else if (latest == cfg_rd_lat + GATE_SLACK) n_at_gate++;
    else if (latest == cfg_rd_lat + GATE_SLACK + 1) n_past_gate++;
    last_release  = release_at;
    exp.out_cycle = release_at + READ_OUT_DELAY;

    // Lanes missing at the gate deadline read as zero
    if (exp.gate) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_queue[l][$].cycle > c + cfg_rd_lat + GATE_SLACK) begin
          for (int w = 0; w < NUM_WORDS; w++) begin
            raw[CODE_W*w+8*l+:8] = '0;
          end
        end
      end
    end

    // Expected result
    exp.raw         = raw;
    exp.corr        = 0;
    exp.uncorr      = 0;
    exp.event_valid = 1'b0;
    exp.event_word  = 0;
    exp.bad         = '0;
    for (int w = 0; w < NUM_WORDS; w++) begin
      ref_result_t result;
      exp.data[WORD_W*w+:WORD_W] = raw[CODE_W*w+:WORD_W];
      if (cfg_ecc && kind != RTAG_MAINT && !exp.gate) begin
        result = secded_ref::decode(raw[CODE_W*w+:WORD_W], raw[CODE_W*w+WORD_W+:CHECK_W]);
        exp.data[WORD_W*w+:WORD_W] = result.data;
        exp.bad[w] = result.uncorrectable;
        if (result.corrected) exp.corr++;
        if (result.uncorrectable) exp.uncorr++;
        if ((result.corrected || result.uncorrectable) && !exp.event_valid) begin
          exp.event_valid    = 1'b1;
          exp.event_word     = w;
          exp.event_syndrome = result.syndrome;
          exp.event_uncorr   = result.uncorrectable;
        end
      end
    end
    if (exp.gate) exp.bad = '1;
    if (kind != RTAG_MAINT && !exp.gate && cfg_ecc) begin
      for (int w = 0; w < NUM_WORDS; w++) begin
        if (blk_poison[block][w] && raw[CODE_W*w+:CODE_W] == mem[block][CODE_W*w+:CODE_W]) begin
          n_poison_read++;
          if (!exp.bad[w]) fail("reference does not see a poisoned word as uncorrectable");
        end
      end
    end
    read_exp.push_back(exp);
    n_reads++;
  endfunction
