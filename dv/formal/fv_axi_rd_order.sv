// =============================================================================
// fv_axi_rd_order.sv : read data order and delivery at one client port
// =============================================================================

module fv_axi_rd_order
  import cou_pkg::*;
#(
    parameter int NUM_IDS   = 2,
    parameter int MAX_LEN   = 1,
    parameter int MAX_OUT   = 2,
    parameter bit INCR_ONLY = 1'b1,
    parameter int POOL      = 4,
    parameter int RET_MAX   = 2,
    parameter int LIVE_K    = 18
) (
  input logic i_clk,

  // Free constants
  input partition_t i_partition,
  input logic       i_live,

  // AXI read master
  input logic                       i_arvalid,
  input axi_id_t                    i_arid,
  input axi_addr_t                  i_araddr,
  input logic      [           7:0] i_arlen,
  input logic      [           2:0] i_arsize,
  input logic      [           1:0] i_arburst,
  input logic      [AXI_USER_W-1:0] i_aruser,
  input logic                       i_rready,

  // Back end
  input logic [NUM_PC-1:0]                   i_req_grant,
  input logic [NUM_PC-1:0]                   i_ret_valid,
  input logic [NUM_PC-1:0][$clog2(POOL)-1:0] i_ret_pick,
  input logic [NUM_PC-1:0]                   i_ret_err
);

  localparam int POOL_W  = $clog2(POOL);
  localparam int ENTRY_W = $clog2(MAX_OUT);
  localparam int SEQ_W   = 5;
  localparam int BEAT_W  = 3;
  localparam int PIECE_W = $clog2(MAX_LEN + 1);
  localparam int AGE_W   = 6;
  localparam int BLOCK_W = AXI_ADDR_W - 6;

  // Read data tag, in the low bits of the block. Only these bits are driven
  // and checked, so the unused return-buffer columns drop out of the model.
  localparam int TAG_W    = SEQ_W + 3;
  localparam int TAG_MARK = TAG_W - 1;
  localparam int TAG_ERR  = TAG_W - 2;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  logic rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // Partition and mode constant
  partition_t partition_r;
  logic       live_r;

  always_ff @(posedge i_clk) begin
    partition_r <= i_partition;
    live_r      <= i_live;
  end

  always_comb begin
    if (started_r) begin
      assume (i_partition == partition_r);
      assume (i_live == live_r);
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                   awready;
  logic                   wready;
  logic                   bvalid;
  axi_id_t                bid;
  logic      [       1:0] bresp;
  logic                   arready;
  logic                   rvalid;
  axi_id_t                rid;
  axi_data_t              rdata;
  logic      [       1:0] rresp;
  logic                   rlast;
  logic      [NUM_PC-1:0] req_valid;
  logic      [NUM_PC-1:0] rsv_ok;
  logic      [NUM_PC-1:0] promote;
  logic      [NUM_PC-1:0] parked;
  req_t      [NUM_PC-1:0] req;
  logic      [NUM_PC-1:0] wb_valid;
  wb_slot_t  [NUM_PC-1:0] wb_slot;
  axi_data_t [NUM_PC-1:0] wb_data;
  axi_strb_t [NUM_PC-1:0] wb_strb;
  logic      [NUM_PC-1:0] rb_valid;
  rb_slot_t  [NUM_PC-1:0] rb_slot;
  axi_data_t [NUM_PC-1:0] rb_data;
  logic      [NUM_PC-1:0] rb_err;
  logic                   stat_rd_first;
  logic      [ LAT_W-1:0] stat_rd_lat;

  cou_axi_port #(
      .PORT(0)
  ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_awvalid      (1'b0),
      .o_awready      (awready),
      .i_awid         ('0),
      .i_awaddr       ('0),
      .i_awlen        ('0),
      .i_awsize       ('0),
      .i_awburst      ('0),
      .i_awuser       ('0),
      .i_wvalid       (1'b0),
      .o_wready       (wready),
      .i_wdata        ('0),
      .i_wstrb        ('0),
      .i_wlast        (1'b0),
      .o_bvalid       (bvalid),
      .i_bready       (1'b1),
      .o_bid          (bid),
      .o_bresp        (bresp),
      .i_arvalid      (i_arvalid),
      .o_arready      (arready),
      .i_arid         (i_arid),
      .i_araddr       (i_araddr),
      .i_arlen        (i_arlen),
      .i_arsize       (i_arsize),
      .i_arburst      (i_arburst),
      .i_aruser       (i_aruser),
      .o_rvalid       (rvalid),
      .i_rready       (i_rready),
      .o_rid          (rid),
      .o_rdata        (rdata),
      .o_rresp        (rresp),
      .o_rlast        (rlast),
      .i_partition    (i_partition),
      .o_req_valid    (req_valid),
      .o_req          (req),
      .i_req_grant    (i_req_grant),
      .i_rd_start_valid('0),
      .i_rd_start_port('0),
      .i_rd_start_burst('0),
      .o_rsv_ok       (rsv_ok),
      .o_promote      (promote),
      .i_parked       ('0),
      .o_parked       (parked),
      .o_wb_valid     (wb_valid),
      .o_wb_slot      (wb_slot),
      .o_wb_data      (wb_data),
      .o_wb_strb      (wb_strb),
      .i_wb_ready     ({NUM_PC{1'b1}}),
      .i_wb_free_valid('0),
      .i_wb_free_slot ('0),
      .i_rb_valid     (rb_valid),
      .i_rb_slot      (rb_slot),
      .i_rb_data      (rb_data),
      .i_rb_err       (rb_err),
      .o_stat_rd_first(stat_rd_first),
      .o_stat_rd_lat  (stat_rd_lat)
  );

  // ===========================================================================
  // AXI burst arithmetic
  // ===========================================================================
  function automatic axi_addr_t beat_address(axi_addr_t addr, logic [7:0] len,
                                             logic [2:0] size, logic [1:0] burst,
                                             logic [BEAT_W-1:0] beat);
    axi_addr_t bytes;
    axi_addr_t region;
    axi_addr_t offset;
    bytes  = axi_addr_t'(1) << size;
    region = axi_addr_t'({1'b0, len} + 9'd1) << size;
    offset = axi_addr_t'(beat) << size;
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP:  return (addr & ~(region - 1)) | ((addr + offset) & (region - 1));
      default:     return (beat == '0) ? addr : (addr & ~(bytes - 1)) + offset;
    endcase
  endfunction

  function automatic logic [BLOCK_W-1:0] beat_block(axi_addr_t addr, logic [7:0] len,
                                                    logic [2:0] size, logic [1:0] burst,
                                                    logic [BEAT_W-1:0] beat);
    axi_addr_t beat_addr;
    beat_addr = beat_address(addr, len, size, burst, beat);
    return beat_addr[AXI_ADDR_W-1:6];
  endfunction

  // Legal and inside the partition, for bursts of at most MAX_LEN + 1 beats
  function automatic logic burst_inside(axi_addr_t addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst,
                                        logic [MAX_LEN:0][BLOCK_W-1:0] blocks,
                                        partition_t partition);
    axi_addr_t bytes;
    axi_addr_t last;
    logic      legal;
    logic      banks_ok;
    bank_t     bank;
    bytes = axi_addr_t'(1) << size;
    last  = beat_address(addr, len, size, burst, BEAT_W'(len));
    legal = (size <= 3'd6);
    case (burst)
      BURST_FIXED: legal = legal && (len <= 8'd15);
      BURST_WRAP:
      legal = legal && ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15))
              && ((addr & (bytes - 1)) == '0);
      default:
      legal = legal && (last >= addr) && (last[AXI_ADDR_W-1:12] == addr[AXI_ADDR_W-1:12]);
    endcase
    banks_ok = 1'b1;
    for (int b = 0; b <= MAX_LEN; b++) begin
      bank = addr_bank({blocks[b], 6'd0});
      if ((b <= len) && ((bank < partition.bank_lo) || (bank > partition.bank_hi))) begin
        banks_ok = 1'b0;
      end
    end
    return legal && !addr_is_maint(addr) && partition.pc_mask[addr_pc(addr)] && banks_ok;
  endfunction

  // Block of a request, rebuilt from its fields by the address map
  function automatic logic [BLOCK_W-1:0] req_block(req_t head, logic pc);
    return {head.row_addr, head.bank[3], head.bank[1:0], pc, head.col, head.bank[2]};
  endfunction

  // ===========================================================================
  // AXI master
  // ===========================================================================
  logic ar_fire;
  logic r_fire;
  logic table_full;

  assign ar_fire = i_arvalid && arready;
  assign r_fire  = rvalid && i_rready;

  // Address held while it waits
  logic                       ar_wait_r;
  axi_id_t                    ar_id_r;
  axi_addr_t                  ar_addr_r;
  logic      [           7:0] ar_len_r;
  logic      [           2:0] ar_size_r;
  logic      [           1:0] ar_burst_r;
  logic      [AXI_USER_W-1:0] ar_user_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ar_wait_r <= 1'b0;
    end else begin
      ar_wait_r <= i_arvalid && !arready;
    end
    ar_id_r    <= i_arid;
    ar_addr_r  <= i_araddr;
    ar_len_r   <= i_arlen;
    ar_size_r  <= i_arsize;
    ar_burst_r <= i_arburst;
    ar_user_r  <= i_aruser;
  end

  always_comb begin
    if (ar_wait_r) begin
      assume (i_arvalid);
      assume ({i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_aruser}
              == {ar_id_r, ar_addr_r, ar_len_r, ar_size_r, ar_burst_r, ar_user_r});
    end
    if (i_arvalid) begin
      assume (i_arid < NUM_IDS);
      assume (i_arlen <= MAX_LEN);
      assume (i_arburst != 2'b11);
      assume (!INCR_ONLY || (i_arburst == BURST_INCR));
      assume (!table_full);
    end
    if (live_r) begin
      assume (i_rready);
    end
  end

  // ===========================================================================
  // Reference table of accepted bursts
  // ===========================================================================
  logic      [MAX_OUT-1:0]              busy_r;
  logic      [MAX_OUT-1:0][MAX_OUT-1:0] older_r;
  axi_id_t   [MAX_OUT-1:0]              entry_id_r;
  logic      [MAX_OUT-1:0][        7:0] entry_len_r;
  logic      [MAX_OUT-1:0]              entry_inside_r;
  logic      [MAX_OUT-1:0]              entry_pc_r;
  logic      [MAX_OUT-1:0][  SEQ_W-1:0] entry_seq_r;
  logic      [MAX_OUT-1:0][ BEAT_W-1:0] entry_pieces_r;
  logic      [MAX_OUT-1:0][MAX_LEN:0][PIECE_W-1:0] entry_piece_r;
  logic      [MAX_OUT-1:0][MAX_LEN:0][BLOCK_W-1:0] entry_block_r;
  logic      [MAX_OUT-1:0][ BEAT_W-1:0] entry_beat_r;
  logic      [MAX_OUT-1:0][  AGE_W-1:0] entry_age_r;
  logic      [MAX_OUT-1:0]              entry_behind_r;
  logic      [ NUM_PC-1:0][  SEQ_W-1:0] piece_seq_r;
  logic      [ENTRY_W-1:0]              free_idx;
  logic                                 ar_inside;
  logic      [ BEAT_W-1:0]              ar_pieces;

  // Blocks and pieces of the burst on AR
  logic [MAX_LEN:0][BLOCK_W-1:0] ar_block;
  logic [MAX_LEN:0][PIECE_W-1:0] ar_piece;
  logic [MAX_LEN:0][BLOCK_W-1:0] ar_piece_block;

  always_comb begin
    for (int b = 0; b <= MAX_LEN; b++) begin
      ar_block[b] = beat_block(i_araddr, i_arlen, i_arsize, i_arburst, BEAT_W'(b));
    end
    ar_piece[0] = '0;
    for (int b = 1; b <= MAX_LEN; b++) begin
      ar_piece[b] = ar_piece[b-1] + PIECE_W'(ar_block[b] != ar_block[b-1]);
    end
    ar_piece_block = '0;
    for (int b = MAX_LEN; b >= 0; b--) begin
      ar_piece_block[ar_piece[b]] = ar_block[b];
    end
  end

  assign table_full = &busy_r;
  assign ar_inside  = burst_inside(i_araddr, i_arlen, i_arsize, i_arburst, ar_block, i_partition);
  assign ar_pieces  = BEAT_W'(ar_piece[i_arlen[PIECE_W-1:0]]) + 1'b1;

  // Another burst of the AR's ID outstanding
  logic same_id_busy;

  always_comb begin
    same_id_busy = 1'b0;
    for (int e = 0; e < MAX_OUT; e++) begin
      if (busy_r[e] && (entry_id_r[e] == i_arid)) begin
        same_id_busy = 1'b1;
      end
    end
  end

  always_comb begin
    free_idx = '0;
    for (int e = MAX_OUT - 1; e >= 0; e--) begin
      if (!busy_r[e]) begin
        free_idx = ENTRY_W'(e);
      end
    end
  end

  // Oldest outstanding burst of the R beat's ID
  logic               head_found;
  logic [ENTRY_W-1:0] head_idx;

  always_comb begin
    head_found = 1'b0;
    head_idx   = '0;
    for (int e = 0; e < MAX_OUT; e++) begin
      if (busy_r[e] && (entry_id_r[e] == rid)) begin
        logic oldest;
        oldest = 1'b1;
        for (int f = 0; f < MAX_OUT; f++) begin
          if ((f != e) && busy_r[f] && (entry_id_r[f] == rid) && older_r[f][e]) begin
            oldest = 1'b0;
          end
        end
        if (oldest) begin
          head_found = 1'b1;
          head_idx   = ENTRY_W'(e);
        end
      end
    end
  end

  // Expected R beat
  logic [ BEAT_W-1:0] exp_beat;
  logic               exp_last;
  logic [  SEQ_W-1:0] exp_seq;
  logic [  TAG_W-1:0] exp_tag;

  always_comb begin
    exp_beat = entry_beat_r[head_idx];
    exp_last = (8'(exp_beat) == entry_len_r[head_idx]);
    exp_seq  = entry_seq_r[head_idx] + SEQ_W'(entry_piece_r[head_idx][exp_beat[PIECE_W-1:0]]);
    exp_tag  = {1'b1, rdata[TAG_ERR], entry_pc_r[head_idx], exp_seq};
  end

  // Burst on the R channel between its first beat and RLAST
  logic               open_r;
  logic [ENTRY_W-1:0] open_idx_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r      <= '0;
      open_r      <= 1'b0;
      piece_seq_r <= '0;
    end else begin
      for (int e = 0; e < MAX_OUT; e++) begin
        if (busy_r[e] && (entry_age_r[e] != '1)) begin
          entry_age_r[e] <= entry_age_r[e] + 1'b1;
        end
      end

      // Beat taken
      if (r_fire) begin
        entry_beat_r[head_idx] <= entry_beat_r[head_idx] + 1'b1;
        open_r                 <= !rlast;
        open_idx_r             <= head_idx;
        if (rlast) begin
          busy_r[head_idx] <= 1'b0;
        end
      end

      // Burst accepted. Inside bursts number their pieces per pseudo-channel
      // in AR order, which is the order they must be granted in.
      if (ar_fire) begin
        busy_r[free_idx]         <= 1'b1;
        entry_id_r[free_idx]     <= i_arid;
        entry_len_r[free_idx]    <= i_arlen;
        entry_inside_r[free_idx] <= ar_inside;
        entry_pc_r[free_idx]     <= addr_pc(i_araddr);
        entry_seq_r[free_idx]    <= piece_seq_r[addr_pc(i_araddr)];
        entry_pieces_r[free_idx] <= ar_pieces;
        entry_piece_r[free_idx]  <= ar_piece;
        entry_block_r[free_idx]  <= ar_piece_block;
        entry_beat_r[free_idx]   <= '0;
        entry_age_r[free_idx]    <= AGE_W'(1);
        entry_behind_r[free_idx] <= same_id_busy;
        for (int f = 0; f < MAX_OUT; f++) begin
          older_r[f][free_idx] <= busy_r[f];
          older_r[free_idx][f] <= 1'b0;
        end
        if (ar_inside) begin
          piece_seq_r[addr_pc(i_araddr)] <= piece_seq_r[addr_pc(i_araddr)] + SEQ_W'(ar_pieces);
        end
      end
    end
  end

  // ===========================================================================
  // Back end
  // ===========================================================================
  // Each pseudo-channel holds up to POOL granted reads and answers them in any
  // order. The data of a read is a tag holding its grant count on the
  // pseudo-channel, so R can tell which grant a beat came from.
  logic [NUM_PC-1:0][  POOL-1:0]                pool_valid_r;
  logic [NUM_PC-1:0][  POOL-1:0][RB_SLOT_W-1:0] pool_slot_r;
  logic [NUM_PC-1:0][  POOL-1:0][    TAG_W-1:0] pool_tag_r;
  logic [NUM_PC-1:0][  POOL-1:0][          1:0] pool_age_r;
  logic [NUM_PC-1:0][ SEQ_W-1:0]                grant_seq_r;
  logic [NUM_PC-1:0]                            pool_full;
  logic [NUM_PC-1:0][POOL_W-1:0]                pool_free;
  logic [NUM_PC-1:0]                            pool_due;
  logic [NUM_PC-1:0][POOL_W-1:0]                pool_due_idx;

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      pool_full[pc]    = &pool_valid_r[pc];
      pool_free[pc]    = '0;
      pool_due[pc]     = 1'b0;
      pool_due_idx[pc] = '0;
      for (int e = POOL - 1; e >= 0; e--) begin
        if (!pool_valid_r[pc][e]) begin
          pool_free[pc] = POOL_W'(e);
        end
        if (pool_valid_r[pc][e] && (pool_age_r[pc][e] == 2'(RET_MAX))) begin
          pool_due[pc]     = 1'b1;
          pool_due_idx[pc] = POOL_W'(e);
        end
      end
    end
  end

  // Grants only for a valid head, returns only for a held read. A read may
  // return from the cycle after its grant, sooner than the read path can,
  // because the port must not depend on a minimum latency. In the liveness
  // mode every head is granted at once and every read is answered within
  // RET_MAX + 1 cycles of its grant.
  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      assume (!i_req_grant[pc] || req_valid[pc]);
      assume (!i_req_grant[pc] || live_r || !pool_full[pc]);
      assume (!i_ret_valid[pc] || pool_valid_r[pc][i_ret_pick[pc]]);
      if (live_r) begin
        assume (i_req_grant[pc] == req_valid[pc]);
        if (pool_due[pc]) begin
          assume (i_ret_valid[pc] && (i_ret_pick[pc] == pool_due_idx[pc]));
        end
      end
    end
  end

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      rb_valid[pc]         = i_ret_valid[pc];
      rb_slot[pc]          = pool_slot_r[pc][i_ret_pick[pc]];
      rb_err[pc]           = i_ret_err[pc];
      rb_data[pc]          = axi_data_t'(pool_tag_r[pc][i_ret_pick[pc]]);
      rb_data[pc][TAG_ERR] = i_ret_err[pc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pool_valid_r <= '0;
      grant_seq_r  <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int e = 0; e < POOL; e++) begin
          if (pool_valid_r[pc][e] && (pool_age_r[pc][e] != 2'(RET_MAX))) begin
            pool_age_r[pc][e] <= pool_age_r[pc][e] + 1'b1;
          end
        end
        if (i_ret_valid[pc]) begin
          pool_valid_r[pc][i_ret_pick[pc]] <= 1'b0;
        end
        if (i_req_grant[pc]) begin
          pool_valid_r[pc][pool_free[pc]] <= 1'b1;
          pool_slot_r[pc][pool_free[pc]]  <= rb_slot_t'(req[pc].slot);
          pool_tag_r[pc][pool_free[pc]]   <= {1'b1, 1'b0, pc[0], grant_seq_r[pc]};
          pool_age_r[pc][pool_free[pc]]   <= '0;
          grant_seq_r[pc]                 <= grant_seq_r[pc] + 1'b1;
        end
      end
    end
  end

  // Piece that the next grant on each pseudo-channel must carry, and the
  // burst it belongs to
  logic [NUM_PC-1:0]              want_found;
  logic [NUM_PC-1:0][BLOCK_W-1:0] want_block;
  logic [NUM_PC-1:0][ENTRY_W-1:0] want_idx;

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      want_found[pc] = 1'b0;
      want_block[pc] = '0;
      want_idx[pc]   = '0;
      for (int e = 0; e < MAX_OUT; e++) begin
        logic [SEQ_W-1:0] offset;
        offset = grant_seq_r[pc] - entry_seq_r[e];
        if (busy_r[e] && entry_inside_r[e] && (entry_pc_r[e] == pc[0]) &&
            (offset < SEQ_W'(entry_pieces_r[e]))) begin
          want_found[pc] = 1'b1;
          want_block[pc] = entry_block_r[e][offset[PIECE_W-1:0]];
          want_idx[pc]   = ENTRY_W'(e);
        end
      end
    end
  end

  // Every piece of a burst granted before this cycle
  function automatic logic all_granted(logic [SEQ_W-1:0] seq_now, logic [SEQ_W-1:0] first,
                                       logic [BEAT_W-1:0] pieces);
    logic [SEQ_W-1:0] offset;
    offset = seq_now - first;
    return offset >= SEQ_W'(pieces);
  endfunction

  // Older bursts of the ID of each grant that still have pieces to grant
  logic [NUM_PC-1:0] grant_passes;

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      grant_passes[pc] = 1'b0;
      for (int f = 0; f < MAX_OUT; f++) begin
        if (busy_r[f] && entry_inside_r[f] && older_r[f][want_idx[pc]]
            && (entry_id_r[f] == entry_id_r[want_idx[pc]])
            && !all_granted(grant_seq_r[entry_pc_r[f]], entry_seq_r[f], entry_pieces_r[f])) begin
          grant_passes[pc] = 1'b1;
        end
      end
    end
  end

  // A granted read that has not returned still owns its slot
  logic [NUM_PC-1:0] slot_taken;

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      slot_taken[pc] = 1'b0;
      for (int e = 0; e < POOL; e++) begin
        if (pool_valid_r[pc][e] && (pool_slot_r[pc][e] == rb_slot_t'(req[pc].slot))) begin
          slot_taken[pc] = 1'b1;
        end
      end
    end
  end

  // Beat held for RREADY
  logic             r_wait_r;
  axi_id_t          r_id_r;
  logic [TAG_W-1:0] r_data_r;
  logic [      1:0] r_resp_r;
  logic             r_last_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      r_wait_r <= 1'b0;
    end else begin
      r_wait_r <= rvalid && !i_rready;
    end
    r_id_r   <= rid;
    r_data_r <= rdata[TAG_W-1:0];
    r_resp_r <= rresp;
    r_last_r <= rlast;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(posedge i_clk) begin
    if (rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        // Granted heads are the next owed piece of the pseudo-channel
        if (req_valid[pc]) begin
          assert (!req[pc].write && !req[pc].row);
        end
        if (i_req_grant[pc]) begin
          assert (want_found[pc]);
          assert (req_block(req[pc], pc[0]) == want_block[pc]);

          // Reads of one ID admitted in AR order across both pseudo-channels,
          // each into a slot that no outstanding read holds
          assert (!grant_passes[pc]);
          assert (!slot_taken[pc]);
        end

        // Pool deep enough for the liveness mode
        if (live_r && i_req_grant[pc]) begin
          assert (!pool_full[pc]);
        end
      end

      // R beat held until taken
      if (r_wait_r) begin
        assert (rvalid);
        assert ({rid, rdata[TAG_W-1:0], rresp, rlast} == {r_id_r, r_data_r, r_resp_r, r_last_r});
      end

      if (rvalid) begin
        // An outstanding burst of the ID, the open burst if there is one
        assert (head_found);
        if (open_r) begin
          assert (head_idx == open_idx_r);
        end

        // ARLEN + 1 beats with RLAST on the last
        assert (rlast == exp_last);

        // Data of the beat's own piece, or zero for a refused burst
        if (entry_inside_r[head_idx]) begin
          assert (rdata[TAG_W-1:0] == exp_tag);
          assert (rresp == (rdata[TAG_ERR] ? RESP_SLVERR : RESP_OKAY));
        end else begin
          assert (rdata[TAG_W-1:0] == '0);
          assert (rresp == RESP_SLVERR);
        end
      end

      // RLAST within LIVE_K cycles of the AR handshake
      if (live_r) begin
        for (int e = 0; e < MAX_OUT; e++) begin
          assert (!busy_r[e] || (entry_age_r[e] <= AGE_W'(LIVE_K)));
        end
      end
    end
  end

  // Reachability, for a cover run
  always @(posedge i_clk) begin
    if (rst_n && r_fire && rlast) begin
      cover (entry_inside_r[head_idx] && (entry_pieces_r[head_idx] >= BEAT_W'(2)));
      cover (entry_inside_r[head_idx] && entry_behind_r[head_idx]);
      cover (entry_inside_r[head_idx] && (rresp == RESP_SLVERR));
      cover (!entry_inside_r[head_idx]);
      cover (live_r && entry_inside_r[head_idx]);
    end
  end

endmodule
