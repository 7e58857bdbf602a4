// =============================================================================
// tb_datapath_stimulus.svh : new operations, requesters and PHY read lanes
// =============================================================================

  // ===========================================================================
  // Strobes and free resources
  // ===========================================================================
  function automatic logic [7:0] word_strobes(strb_kind_e kind);
    logic [7:0] strobes;
    case (kind)
      STRB_EMPTY: strobes = 8'h00;
      STRB_FULL:  strobes = 8'hFF;
      default: begin
        strobes = 8'($urandom_range(254, 1));
      end
    endcase
    return strobes;
  endfunction

  // Strobes of a piece; with_partial forces at least one partial word
  function automatic axi_strb_t random_strobes(bit allow_partial, bit with_partial);
    axi_strb_t  strb;
    strb_kind_e kind;
    int         forced;
    forced = $urandom_range(NUM_WORDS - 1);
    for (int w = 0; w < NUM_WORDS; w++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 15) begin
        kind = STRB_EMPTY;
      end else if (pick < 55 || !allow_partial) begin
        kind = STRB_FULL;
      end else begin
        kind = STRB_PARTIAL;
      end
      if (with_partial && w == forced) begin
        kind = STRB_PARTIAL;
      end
      strb[8*w+:8] = word_strobes(kind);
    end
    return strb;
  endfunction

  function automatic int free_block();
    int start;
    start = $urandom_range(NUM_BLOCKS - 1);
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      int b;
      b = (start + k) % NUM_BLOCKS;
      if (!blk_busy[b]) begin
        return b;
      end
    end
    return -1;
  endfunction

  function automatic int free_rmw();
    for (int k = 0; k < RMW_SLOTS; k++) begin
      if (!rmw_busy[k]) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int free_slot_of(int req);
    for (int k = 0; k < REQ_SLOTS; k++) begin
      int s;
      s = req * WB_PORT_SLOTS + (req_next[req] + k) % WB_PORT_SLOTS;
      if (!slot_busy[s]) begin
        req_next[req] = (req_next[req] + k + 1) % WB_PORT_SLOTS;
        return s;
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // New operations
  // ===========================================================================
  // Returns the block of the RMW read to issue, or -1
  function automatic int start_write(bit rmw_op, output int rmw);
    write_op_t   op;
    slot_write_t piece;
    int          block;
    int          req;
    int          slot;
    int          k;
    rmw   = 0;
    block = free_block();
    req   = $urandom_range(NUM_REQS - 1);
    slot  = free_slot_of(req);
    k     = rmw_op ? free_rmw() : 0;
    if (block < 0 || slot < 0 || k < 0) return -1;

    blk_busy[block]    = 1'b1;
    slot_busy[slot]    = 1'b1;
    slot_written[slot] = 1'b0;
    piece.slot         = slot;
    piece.data         = secded_ref::random_data();
    piece.strb         = random_strobes(rmw_op, rmw_op);
    req_queue[req].push_back(piece);

    op.block = block;
    op.slot  = slot;
    op.req   = req;
    op.merge = rmw_op;
    op.rmw   = k;
    write_ops.push_back(op);

    if (rmw_op) begin
      rmw_busy[k] = 1'b1;
      rmw_have[k] = 1'b0;
      rmw         = k;
      n_rmw_reads++;
      return block;
    end
    return -1;
  endfunction

  function automatic int ready_write();
    foreach (write_ops[i]) begin
      if (slot_written[write_ops[i].slot] && cyc >= slot_ready_at[write_ops[i].slot]
          && (!write_ops[i].merge || rmw_have[write_ops[i].rmw])) begin
        return i;
      end
    end
    return -1;
  endfunction

  // One command at most per cycle
  task automatic stimulus(bit new_ops, bit readback);
    int         w;
    int         block;
    int         rmw;
    rtag_kind_e kind;
    block = -1;
    rmw   = 0;
    kind  = RTAG_CLIENT;
    w     = ready_write();

    if (readback) begin
      // Every block once, clean
      if (!(last_cmd_cycle == cyc - 1 && last_cmd_phase) && readback_next < NUM_BLOCKS) begin
        block = readback_next;
        readback_next++;
      end
    end else if (w >= 0 && chance(70)) begin
      issue_write(w);
    end else if (new_ops && ops_done < cfg_ops && cyc >= reads_allowed_at && !chance(
            pct_idle
        )) begin
      if (chance(pct_rmw)) begin
        block = start_write(1'b1, rmw);
        kind  = RTAG_RMW;
        ops_done++;
      end else if (chance(pct_write)) begin
        void'(start_write(1'b0, rmw));
        ops_done++;
      end else begin
        block = free_block();
        if (block >= 0) begin
          kind = chance(pct_maint) ? RTAG_MAINT : RTAG_CLIENT;
          if (kind == RTAG_MAINT) n_maint++;
          ops_done++;
        end
      end
    end

    if (block >= 0) begin
      issue_read(kind, block, rmw, !readback);
    end
  endtask

  // ===========================================================================
  // Slot writes from the requesters
  // ===========================================================================
  task automatic drive_requesters();
    for (int r = 0; r < NUM_REQS; r++) begin
      // A requester starts once it has req_batch pieces, so they contend
      if (req_batch > 1 && (req_queue[r].size() >= req_batch
                            || (step != STEP_RUN && req_queue[r].size() != 0))) begin
        req_holding[r] = 1'b1;
      end
      if (req_queue[r].size() != 0 && (req_holding[r] || chance(70) && req_batch == 1)) begin
        req_holding[r] = 1'b1;
        wr_valid[r] = 1'b1;
        wr_slot[r] = wb_slot_t'(req_queue[r][0].slot);
        wr_data[r] = req_queue[r][0].data;
        wr_strb[r] = req_queue[r][0].strb;
      end else begin
        wr_valid[r] = 1'b0;
        wr_slot[r]  = wb_slot_t'(r * WB_PORT_SLOTS);
        wr_data[r]  = secded_ref::random_data();
        wr_strb[r]  = '0;
      end
    end
  endtask

  task automatic sample_requesters();
    for (int r = 0; r < NUM_REQS; r++) begin
      // Round robin serves a waiting requester within NUM_REQS grants
      if (wr_valid[r] && !wr_ready[r]) begin
        req_wait[r]++;
        if (req_wait[r] >= NUM_REQS)
          fail($sformatf("requester %0d waited %0d cycles", r, req_wait[r]));
      end else begin
        req_wait[r] = 0;
      end
      if (wr_ready[r] && !wr_valid[r]) fail($sformatf("ready %0d without valid", r));
      if (wr_valid[r] && wr_ready[r]) begin
        slot_write_t piece;
        piece                     = req_queue[r].pop_front();
        req_holding[r]            = (req_queue[r].size() != 0) && (req_batch > 1);
        slot_data[piece.slot]     = piece.data;
        slot_strb[piece.slot]     = piece.strb;
        slot_written[piece.slot]  = 1'b1;
        slot_ready_at[piece.slot] = cyc + 2;
      end
    end
    if ($countones(wr_ready) > 1) fail("more than one requester granted");
  endtask

  // ===========================================================================
  // PHY read lanes
  // ===========================================================================
  task automatic drive_lanes();
    phy_valid = '0;
    phy_rdata = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_queue[l].size() != 0 && lane_queue[l][0].cycle < cyc) begin
        fail($sformatf("lane %0d beat missed its cycle", l));
        void'(lane_queue[l].pop_front());
      end
      if (lane_queue[l].size() != 0 && lane_queue[l][0].cycle == cyc) begin
        lane_beat_t beat;
        beat         = lane_queue[l].pop_front();
        phy_valid[l] = 1'b1;
        for (int w = 0; w < NUM_WORDS; w++) begin
          phy_rdata[CODE_W*w+8*l+:8] = beat.data[8*w+:8];
        end
      end else if (cyc < garbage_until && chance(20)) begin
        // Data of reads issued before the reset
        phy_valid[l] = 1'b1;
        for (int w = 0; w < NUM_WORDS; w++) begin
          phy_rdata[CODE_W*w+8*l+:8] = 8'($urandom);
        end
        n_garbage++;
      end
    end
  endtask
