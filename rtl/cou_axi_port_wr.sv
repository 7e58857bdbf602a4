// =============================================================================
// cou_axi_port_wr.sv : write bursts, piece merge and B ordering
// =============================================================================

module cou_axi_port_wr
  import cou_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI write address, with its decode
    input  logic            i_awvalid,
    output logic            o_awready,
    input  axi_id_t         i_awid,
    input  axi_addr_t       i_awaddr,
    input  logic      [7:0] i_awlen,
    input  logic      [2:0] i_awsize,
    input  logic      [1:0] i_awburst,
    input  logic            i_aw_pc,
    input  logic            i_aw_row,
    input  logic            i_aw_error,
    input  logic      [6:0] i_aw_pieces,

    // AXI write data
    input  logic      i_wvalid,
    output logic      o_wready,
    input  axi_data_t i_wdata,
    input  axi_strb_t i_wstrb,
    input  logic      i_wlast,

    // AXI write response
    output logic          o_bvalid,
    input  logic          i_bready,
    output axi_id_t       o_bid,
    output logic    [1:0] o_bresp,

    // Write pieces toward the request queues
    output logic [NUM_PC-1:0] o_piece_valid,
    output req_t [NUM_PC-1:0] o_piece,
    input  logic [NUM_PC-1:0] i_piece_take,

    // Write pieces admitted by the arbiters
    input logic   [NUM_PC-1:0] i_grant_valid,
    input logic   [NUM_PC-1:0] i_grant_row,
    input burst_t [NUM_PC-1:0] i_grant_burst,

    // Write-buffer writes
    output logic      [NUM_PC-1:0] o_wb_valid,
    output wb_slot_t  [NUM_PC-1:0] o_wb_slot,
    output axi_data_t [NUM_PC-1:0] o_wb_data,
    output axi_strb_t [NUM_PC-1:0] o_wb_strb,
    input  logic      [NUM_PC-1:0] i_wb_ready,

    // Write-buffer slot release
    input logic     [NUM_PC-1:0] i_wb_free_valid,
    input wb_slot_t [NUM_PC-1:0] i_wb_free_slot
);

  localparam int PAGE_W = 12;
  localparam int BLOCK_W = 6;
  localparam int PIECE_W = 7;
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int OUT_DEPTH = 2;

  typedef logic [PAGE_W-1:0] page_addr_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [PIECE_W-1:0] piece_cnt_t;
  typedef logic [WB_OFFSET_W-1:0] wb_offset_t;
  typedef logic [MAX_BURSTS-1:0] burst_vec_t;

  // Accepted AW, in AW order, waiting for its W beats
  typedef struct packed {
    burst_t     idx;
    logic       pc;
    logic       error;
    logic       row;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    wb_offset_t slot;
  } w_burst_t;

  // Merged piece on its way to the write buffer
  typedef struct packed {
    axi_data_t  data;
    axi_strb_t  strb;
    wb_offset_t slot;
    logic       pc;
    burst_t     idx;
    logic       row;
    axi_addr_t  addr;
  } w_piece_t;

  function automatic word_mask_t strb_any(axi_strb_t strb);
    word_mask_t mask;
    for (int w = 0; w < NUM_WORDS; w++) begin
      mask[w] = |strb[8*w+:8];
    end
    return mask;
  endfunction

  function automatic word_mask_t strb_partial(axi_strb_t strb);
    word_mask_t mask;
    for (int w = 0; w < NUM_WORDS; w++) begin
      mask[w] = (|strb[8*w+:8]) && !(&strb[8*w+:8]);
    end
    return mask;
  endfunction

  function automatic req_t piece_req(axi_addr_t addr, wb_offset_t slot, burst_t idx,
                                     word_mask_t word_en, word_mask_t word_partial);
    req_t req;
    req              = '0;
    req.write        = 1'b1;
    req.row          = 1'b0;
    req.bank         = addr_bank(addr);
    req.row_addr     = addr_row(addr);
    req.col          = addr_col(addr);
    req.slot         = wb_base(req_id_t'(PORT)) | wb_slot_t'(slot);
    req.burst        = idx;
    req.word_en      = word_en;
    req.word_partial = word_partial;
    req.probe        = '0;
    return req;
  endfunction

  // ===========================================================================
  // Burst table
  // ===========================================================================
  burst_vec_t                               valid_r;
  burst_vec_t                               wlast_r;
  burst_vec_t                               responded_r;
  burst_vec_t                               blocked_r;

  axi_id_t                                  tbl_id_r         [MAX_BURSTS];
  logic                                     tbl_error_r      [MAX_BURSTS];
  burst_t                                   tbl_pred_r       [MAX_BURSTS];
  piece_cnt_t                               remaining_r      [MAX_BURSTS];

  logic                                     tail_valid_r     [   NUM_IDS];
  burst_t                                   tail_idx_r       [   NUM_IDS];

  // ===========================================================================
  // AW acceptance and write-buffer rings
  // ===========================================================================
  // An accepted AW is decoded from flops in the next cycle, which takes its
  // write-buffer slots in this port's region and queues it for its W beats,
  // so the burst decode is never in front of a queue or ring update.
  logic                                     table_free;
  burst_t                                   alloc_idx;
  logic                                     aw_fire;
  logic                                     acc_valid;
  burst_t                                   acc_idx;
  logic                                     acc_pc;
  logic                                     acc_error;
  piece_cnt_t                               acc_pieces;
  wb_offset_t                               acc_slot;
  logic       [NUM_PC-1:0][WB_OFFSET_W-1:0] wb_free_offset;
  logic       [NUM_PC-1:0]                  unused_advance;
  logic       [NUM_PC-1:0][WB_OFFSET_W-1:0] unused_free_slot;
  logic       [NUM_PC-1:0][  WB_OFFSET_W:0] unused_ring_used;

  // Payload of the AW accepted in the previous cycle
  logic                                     acc_row_r;
  axi_addr_t                                acc_addr_r;
  logic       [       7:0]                  acc_len_r;
  logic       [       2:0]                  acc_size_r;
  logic       [       1:0]                  acc_burst_r;
  w_burst_t                                 aw_entry;

  // Slots are released by their offset in this port's region
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_free
    assign wb_free_offset[pc] = i_wb_free_slot[pc][WB_OFFSET_W-1:0];
  end

  cou_axi_port_accept #(
      .SLOTS(WB_PORT_SLOTS)
  ) u_accept (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_awvalid),
      .o_ready       (o_awready),
      .i_len         (i_awlen),
      .i_pc          (i_aw_pc),
      .i_error       (i_aw_error),
      .i_pieces      (i_aw_pieces),
      .i_busy        (valid_r),
      .o_table_free  (table_free),
      .o_idx         (alloc_idx),
      .o_acc_valid   (acc_valid),
      .o_acc_idx     (acc_idx),
      .o_acc_pc      (acc_pc),
      .o_acc_error   (acc_error),
      .o_acc_pieces  (acc_pieces),
      .o_acc_slot    (acc_slot),
      .i_release     (i_wb_free_valid),
      .i_release_slot(wb_free_offset),
      .o_advance     (unused_advance),
      .o_free_slot   (unused_free_slot),
      .o_used        (unused_ring_used)
  );

  assign aw_fire = i_awvalid && o_awready;

  always_ff @(posedge i_clk) begin
    acc_row_r   <= i_aw_row;
    acc_addr_r  <= i_awaddr;
    acc_len_r   <= i_awlen;
    acc_size_r  <= i_awsize;
    acc_burst_r <= i_awburst;
  end

  always_comb begin
    aw_entry       = '0;
    aw_entry.idx   = acc_idx;
    aw_entry.pc    = acc_pc;
    aw_entry.error = acc_error;
    aw_entry.row   = acc_row_r && !acc_error;
    aw_entry.addr  = acc_addr_r;
    aw_entry.len   = acc_len_r;
    aw_entry.size  = acc_size_r;
    aw_entry.burst = acc_burst_r;
    aw_entry.slot  = acc_slot;
  end

  // ===========================================================================
  // W order queue
  // ===========================================================================
  logic           border_empty;
  logic           border_full;
  w_burst_t       border_head;
  logic           border_pop;
  w_burst_t [1:0] unused_border_look;

  cou_axi_port_fifo #(
      .DEPTH(MAX_BURSTS),
      .T    (w_burst_t)
  ) u_border (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (acc_valid),
      .i_data (aw_entry),
      .i_pop  (border_pop),
      .o_head (border_head),
      .o_kept (unused_border_look[0]),
      .o_next (unused_border_look[1]),
      .o_empty(border_empty),
      .o_full (border_full)
  );

  // ===========================================================================
  // W context and piece merge
  // ===========================================================================
  logic                             ctx_valid_r;
  burst_t                           ctx_idx_r;
  logic                             ctx_pc_r;
  logic                             ctx_error_r;
  logic                             ctx_row_r;
  logic       [AXI_ADDR_W-1:PAGE_W] ctx_page_r;
  page_addr_t                       ctx_addr_r;
  logic       [                3:0] ctx_wrap_len_r;
  logic       [                7:0] ctx_left_r;
  logic       [                2:0] ctx_size_r;
  logic       [                1:0] ctx_burst_r;
  wb_offset_t                       ctx_slot_r;

  logic                             merge_open_r;
  axi_data_t                        merge_data_r;
  axi_strb_t                        merge_strb_r;

  logic                             row_busy;

  logic                             out_full;
  logic                             out_empty;
  w_piece_t                         out_head;
  logic                             out_pop;
  w_piece_t                         out_entry;

  logic                             w_fire;
  logic                             w_last;
  logic                             w_finish;
  logic                             ctx_free;
  logic                             piece_end;
  page_addr_t                       beat_next;
  logic                             beat_new_block;
  axi_data_t                        merged_data;
  axi_strb_t                        merged_strb;

  cou_axi_port_beat u_beat (
      .i_addr     (ctx_addr_r),
      .i_wrap_len (ctx_wrap_len_r),
      .i_size     (ctx_size_r),
      .i_burst    (ctx_burst_r),
      .o_next     (beat_next),
      .o_new_block(beat_new_block)
  );

  assign o_wready = i_rst_n && ctx_valid_r && (ctx_error_r || !out_full);
  assign w_fire = i_wvalid && o_wready;
  assign w_last = (ctx_left_r == '0);
  assign w_finish = w_fire && w_last;
  assign ctx_free = !ctx_valid_r || w_finish;

  // A row burst collects its piece masks in the row store, which holds one
  // burst at a time, so the next row burst waits until the store is emptied.
  assign border_pop = ctx_free && !border_empty && !(border_head.row && row_busy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= 1'b0;
    end else if (border_pop) begin
      ctx_valid_r <= 1'b1;
    end else if (w_finish) begin
      ctx_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (border_pop) begin
      ctx_idx_r      <= border_head.idx;
      ctx_pc_r       <= border_head.pc;
      ctx_error_r    <= border_head.error;
      ctx_row_r      <= border_head.row;
      ctx_page_r     <= border_head.addr[AXI_ADDR_W-1:PAGE_W];
      ctx_addr_r     <= border_head.addr[PAGE_W-1:0];
      ctx_wrap_len_r <= border_head.len[3:0];
      ctx_left_r     <= border_head.len;
      ctx_size_r     <= border_head.size;
      ctx_burst_r    <= border_head.burst;
      ctx_slot_r     <= border_head.slot;
    end else if (w_fire) begin
      ctx_addr_r <= beat_next;
      ctx_left_r <= ctx_left_r - 8'd1;
      if (piece_end) begin
        ctx_slot_r <= ctx_slot_r + wb_offset_t'(1);
      end
    end
  end

  // Merge, later beat wins
  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      merged_data[8*b+:8] = i_wstrb[b] ? i_wdata[8*b+:8] : merge_data_r[8*b+:8];
    end
    merged_strb = i_wstrb | (merge_open_r ? merge_strb_r : '0);
  end

  assign piece_end = w_last || beat_new_block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_open_r <= 1'b0;
    end else if (w_fire && !ctx_error_r) begin
      merge_open_r <= !piece_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_fire && !ctx_error_r && !piece_end) begin
      merge_data_r <= merged_data;
      merge_strb_r <= merged_strb;
    end
  end

  always_comb begin
    out_entry      = '0;
    out_entry.data = merged_data;
    out_entry.strb = merged_strb;
    out_entry.slot = ctx_slot_r;
    out_entry.pc   = ctx_pc_r;
    out_entry.idx  = ctx_idx_r;
    out_entry.row  = ctx_row_r;
    out_entry.addr = {ctx_page_r, ctx_addr_r[PAGE_W-1:BLOCK_W], BLOCK_W'(0)};
  end
  w_piece_t [1:0] unused_out_look;

  cou_axi_port_fifo #(
      .DEPTH(OUT_DEPTH),
      .T    (w_piece_t)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_fire && !ctx_error_r && piece_end),
      .i_data (out_entry),
      .i_pop  (out_pop),
      .o_head (out_head),
      .o_kept (unused_out_look[0]),
      .o_next (unused_out_look[1]),
      .o_empty(out_empty),
      .o_full (out_full)
  );

  // ===========================================================================
  // Write-buffer write, then the piece request
  // ===========================================================================
  logic push_valid_r;
  logic push_pc_r;
  req_t push_req_r;
  logic push_go;
  logic push_room;
  logic wb_fire;
  logic push_yield;
  word_mask_t head_word_en;
  word_mask_t head_word_partial;

  assign head_word_en      = strb_any(out_head.strb);
  assign head_word_partial = strb_partial(out_head.strb);

  assign push_go           = push_valid_r && i_piece_take[push_pc_r] && !push_yield;
  assign push_room         = !push_valid_r || push_go;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_wb
    assign o_wb_valid[pc] = !out_empty && (out_head.pc == 1'(pc)) && (out_head.row || push_room);
    assign o_wb_slot[pc]  = wb_base(req_id_t'(PORT)) | wb_slot_t'(out_head.slot);
    assign o_wb_data[pc]  = out_head.data;
    assign o_wb_strb[pc]  = out_head.strb;
  end

  assign wb_fire = o_wb_valid[out_head.pc] && i_wb_ready[out_head.pc];
  assign out_pop = wb_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else if (wb_fire && !out_head.row) begin
      push_valid_r <= 1'b1;
    end else if (push_go) begin
      push_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_fire && !out_head.row) begin
      push_pc_r <= out_head.pc;
      push_req_r <= piece_req(
          out_head.addr, out_head.slot, out_head.idx, head_word_en, head_word_partial
      );
    end
  end

  // ===========================================================================
  // Row writes
  // ===========================================================================
  // A row write is offered only once every beat is in the write buffer, as
  // one row request or, demoted, as its 64 column pieces.
  logic emit_valid;
  logic emit_pc;
  req_t emit_req;
  logic emit_go;
  logic emit_yield;
  logic push_older_r;
  logic row_start;

  cou_axi_port_row #(
      .PORT(PORT)
  ) u_row (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_claim      (border_pop && border_head.row),
      .o_busy       (row_busy),
      .i_store_valid(wb_fire && out_head.row),
      .i_store_pc   (out_head.pc),
      .i_store_idx  (out_head.idx),
      .i_store_addr (out_head.addr),
      .i_store_slot (out_head.slot),
      .i_store_strb (out_head.strb),
      .o_start      (row_start),
      .o_emit_valid (emit_valid),
      .o_emit_pc    (emit_pc),
      .o_emit_req   (emit_req),
      .i_emit_go    (emit_go)
  );

  assign emit_go = emit_valid && i_piece_take[emit_pc] && !emit_yield;

  // Pieces go to a queue in AW order. A merged piece that was waiting when the
  // row store filled is older than the row burst and goes first, and any later
  // one on the same pseudo-channel waits for the row store to empty.
  assign emit_yield = push_valid_r && push_older_r && (push_pc_r == emit_pc);
  assign push_yield = emit_valid && !push_older_r && (push_pc_r == emit_pc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_older_r <= 1'b0;
    end else if (row_start) begin
      push_older_r <= push_valid_r && !push_go;
    end else if (push_go) begin
      push_older_r <= 1'b0;
    end
  end

  // Piece outputs
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_piece
    logic push_here;

    assign push_here         = push_valid_r && (push_pc_r == 1'(pc)) && !push_yield;
    assign o_piece_valid[pc] = push_here || (emit_valid && (emit_pc == 1'(pc)));
    assign o_piece[pc]       = push_here ? push_req_r : emit_req;
  end

  // ===========================================================================
  // Burst table control
  // ===========================================================================
  // Pieces still to be admitted. A row request stands for all of them.
  //
  // The grant arrives late in the cycle, at the end of the admission path
  // through the arbiter, so it is registered first and counted in the next
  // cycle. remaining_now subtracts the registered grant from the count, which
  // is what the B pick reads, so a response still loads in the cycle after
  // the last grant.
  logic       [NUM_PC-1:0] grant_valid_r;
  logic       [NUM_PC-1:0] grant_row_r;
  burst_t     [NUM_PC-1:0] grant_burst_r;
  piece_cnt_t [NUM_PC-1:0] grant_cost;
  piece_cnt_t              remaining_now [MAX_BURSTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= '0;
    end else begin
      grant_valid_r <= i_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    grant_row_r   <= i_grant_row;
    grant_burst_r <= i_grant_burst;
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_cost
    assign grant_cost[pc] = grant_row_r[pc] ? piece_cnt_t'(ROW_BEATS) : piece_cnt_t'(1);
  end

  always_comb begin
    for (int e = 0; e < MAX_BURSTS; e++) begin
      remaining_now[e] = remaining_r[e]
          - ((grant_valid_r[0] && (grant_burst_r[0] == burst_t'(e))) ? grant_cost[0] : '0)
          - ((grant_valid_r[1] && (grant_burst_r[1] == burst_t'(e))) ? grant_cost[1] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < MAX_BURSTS; e++) begin
      if (!i_rst_n) begin
        remaining_r[e] <= '0;
      end else if (acc_valid && (acc_idx == burst_t'(e))) begin
        remaining_r[e] <= acc_error ? '0 : acc_pieces;
      end else begin
        remaining_r[e] <= remaining_now[e];
      end
    end
  end

  // Response pick
  logic             b_valid_r;
  burst_t           b_idx_r;
  axi_id_t          b_id_r;
  logic       [1:0] b_resp_r;
  logic             b_fire;
  logic             b_load;

  burst_vec_t       b_candidate;
  logic             b_pick_valid;
  burst_t           b_pick_idx;

  assign b_fire = o_bvalid && i_bready;
  assign b_load = (!b_valid_r || b_fire) && b_pick_valid;

  // Responses wait for WLAST and for admission of every piece. A burst whose
  // predecessor of the same ID sits in the B register may be picked, because
  // it loads only when that response is taken.
  always_comb begin
    for (int e = 0; e < MAX_BURSTS; e++) begin
      b_candidate[e] = valid_r[e] && wlast_r[e] && !responded_r[e] && (remaining_now[e] == '0)
                    && (!blocked_r[e] || (b_valid_r && (tbl_pred_r[e] == b_idx_r)));
    end
  end

  always_comb begin
    b_pick_valid = 1'b0;
    b_pick_idx   = '0;
    for (int e = MAX_BURSTS - 1; e >= 0; e--) begin
      if (b_candidate[e]) begin
        b_pick_valid = 1'b1;
        b_pick_idx   = burst_t'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      wlast_r     <= '0;
      responded_r <= '0;
      blocked_r   <= '0;
    end else begin
      for (int e = 0; e < MAX_BURSTS; e++) begin
        if (b_fire && blocked_r[e] && (tbl_pred_r[e] == b_idx_r)) begin
          blocked_r[e] <= 1'b0;
        end
      end
      if (w_finish) begin
        wlast_r[ctx_idx_r] <= 1'b1;
      end
      if (b_load) begin
        responded_r[b_pick_idx] <= 1'b1;
      end
      if (b_fire) begin
        valid_r[b_idx_r] <= 1'b0;
      end
      if (aw_fire) begin
        valid_r[alloc_idx] <= 1'b1;
        wlast_r[alloc_idx] <= 1'b0;
        responded_r[alloc_idx] <= 1'b0;
        blocked_r[alloc_idx]   <= tail_valid_r[i_awid]
                               && !(b_fire && (tail_idx_r[i_awid] == b_idx_r));
      end
    end
  end

  // Written whenever an AW is offered, as on the read side
  always_ff @(posedge i_clk) begin
    if (i_awvalid && table_free) begin
      tbl_id_r[alloc_idx]   <= i_awid;
      tbl_pred_r[alloc_idx] <= tail_idx_r[i_awid];
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_valid) begin
      tbl_error_r[acc_idx] <= acc_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        tail_valid_r[i] <= 1'b0;
      end
    end else begin
      if (b_fire && (tail_idx_r[b_id_r] == b_idx_r)) begin
        tail_valid_r[b_id_r] <= 1'b0;
      end
      if (aw_fire) begin
        tail_valid_r[i_awid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      tail_idx_r[i_awid] <= alloc_idx;
    end
  end

  // B register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (b_load) begin
      b_valid_r <= 1'b1;
    end else if (b_fire) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_idx_r  <= b_pick_idx;
      b_id_r   <= tbl_id_r[b_pick_idx];
      b_resp_r <= tbl_error_r[b_pick_idx] ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign o_bvalid = i_rst_n && b_valid_r;
  assign o_bid    = b_id_r;
  assign o_bresp  = b_resp_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // Master obligations on AW and W
  a_aw_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_awvalid && !o_awready)
    |=> (i_awvalid && $stable({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst})));
  a_w_stable  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wvalid && !o_wready) |=> (i_wvalid && $stable({i_wdata, i_wstrb, i_wlast})));
  a_wlast     : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire |-> (i_wlast == w_last));

  // B handshake
  a_b_held    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bvalid && !i_bready) |=> (o_bvalid && $stable({o_bid, o_bresp})));

  // Write-buffer handshake, and slot release in this port's region
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_check
    a_wb_held        : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wb_valid[pc] && !i_wb_ready[pc])
      |=> (o_wb_valid[pc] && $stable({o_wb_slot[pc], o_wb_data[pc], o_wb_strb[pc]})));
    a_free_region    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_free_valid[pc]
      |-> (i_wb_free_slot[pc][WB_SLOT_W-1:WB_OFFSET_W] == (WB_SLOT_W - WB_OFFSET_W)'(PORT)));
    a_grant_pending  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid[pc]
      |-> (valid_r[i_grant_burst[pc]] && (remaining_now[i_grant_burst[pc]] != '0)));
    a_grant_row_all  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant_valid[pc] && i_grant_row[pc])
      |-> (remaining_now[i_grant_burst[pc]] == piece_cnt_t'(ROW_BEATS)));
  end

  // Burst table
  a_border_room    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    acc_valid |-> !border_full);
  a_b_after_pieces : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_load |-> (wlast_r[b_pick_idx] && (remaining_now[b_pick_idx] == '0)));
`endif
// verilog_format: on

endmodule
