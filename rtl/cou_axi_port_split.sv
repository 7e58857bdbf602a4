// =============================================================================
// cou_axi_port_split.sv : read burst splitter of one pseudo-channel
// =============================================================================

module cou_axi_port_split
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepted bursts of this pseudo-channel, in AR order
    input  logic   i_push,
    input  burst_t i_push_idx,
    output logic   o_full,

    // Burst at the head of the queue, looked up in the burst table
    output burst_t          o_head_idx,
    input  axi_addr_t       i_head_addr,
    input  logic      [3:0] i_head_len,
    input  logic      [2:0] i_head_size,
    input  logic      [1:0] i_head_burst,
    input  logic      [6:0] i_head_pieces,
    input  logic            i_head_row,

    // Read pieces toward the request queue, with the first and last of the
    // burst marked
    output logic o_piece_valid,
    output req_t o_piece,
    output logic o_piece_first,
    output logic o_piece_last,
    input  logic i_piece_take
);

  localparam int PAGE_W = 12;
  localparam int BLOCK_W = 6;
  localparam int PIECE_W = 7;

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [PIECE_W-1:0] piece_cnt_t;

  // Beats of a WRAP burst, as a power of two
  function automatic logic [2:0] wrap_log_len(logic [3:0] len);
    case (len)
      4'd1:    return 3'd1;
      4'd3:    return 3'd2;
      4'd7:    return 3'd3;
      default: return 3'd4;
    endcase
  endfunction

  // ===========================================================================
  // Burst queue
  // ===========================================================================
  logic queue_empty;
  logic queue_pop;
  burst_t [1:0] unused_queue_look;

  cou_axi_port_fifo #(
      .DEPTH(MAX_BURSTS),
      .T    (burst_t)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_push_idx),
      .i_pop  (queue_pop),
      .o_head (o_head_idx),
      .o_kept (unused_queue_look[0]),
      .o_next (unused_queue_look[1]),
      .o_empty(queue_empty),
      .o_full (o_full)
  );

  // ===========================================================================
  // Piece walk
  // ===========================================================================
  logic                             active_r;
  logic                             row_r;
  burst_t                           idx_r;
  logic       [AXI_ADDR_W-1:PAGE_W] page_r;
  block_t                           block_r;
  block_t                           block_mask_r;
  piece_cnt_t                       left_r;
  logic                             first_r;

  logic                             emit;
  logic                             done;
  axi_addr_t                        piece_addr;
  block_t                           head_mask;
  logic       [                2:0] head_log_len;
  logic       [                4:0] head_log_window;
  block_t                           unused_head_offset;

  assign unused_head_offset = i_head_addr[BLOCK_W-1:0];
  assign emit = active_r && i_piece_take;
  assign done = emit && (left_r == piece_cnt_t'(1));
  assign queue_pop = (!active_r || done) && !queue_empty;

  // Blocks of a WRAP window step modulo the window, so the start block comes
  // round again when the start is not block aligned.
  assign head_log_len = wrap_log_len(i_head_len);
  assign head_log_window = 5'(i_head_size) + 5'(head_log_len);

  always_comb begin
    if (i_head_burst != BURST_WRAP) begin
      head_mask = '1;
    end else if (head_log_window <= 5'(BLOCK_W)) begin
      head_mask = '0;
    end else begin
      head_mask = block_t'((7'd1 << (head_log_window - 5'(BLOCK_W))) - 7'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (queue_pop) begin
      active_r <= 1'b1;
    end else if (done) begin
      active_r <= 1'b0;
    end
  end

  // A row burst leaves as one request for all of its slots
  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      row_r        <= i_head_row;
      idx_r        <= o_head_idx;
      page_r       <= i_head_addr[AXI_ADDR_W-1:PAGE_W];
      block_r      <= i_head_addr[PAGE_W-1:BLOCK_W];
      block_mask_r <= head_mask;
      left_r       <= i_head_row ? piece_cnt_t'(1) : i_head_pieces;
      first_r      <= 1'b1;
    end else if (emit) begin
      block_r <= (block_r & ~block_mask_r) | ((block_r + block_t'(1)) & block_mask_r);
      left_r  <= left_r - piece_cnt_t'(1);
      first_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Piece request
  // ===========================================================================
  // A row burst starts at block 0, which decodes to bank A of its VBA and
  // column 0. The return slot is given at the queue head.
  assign piece_addr = {page_r, block_r, BLOCK_W'(0)};

  always_comb begin
    o_piece              = '0;
    o_piece.write        = 1'b0;
    o_piece.row          = row_r;
    o_piece.bank         = addr_bank(piece_addr);
    o_piece.row_addr     = addr_row(piece_addr);
    o_piece.col          = addr_col(piece_addr);
    o_piece.slot         = '0;
    o_piece.burst        = idx_r;
    o_piece.word_en      = '1;
    o_piece.word_partial = '0;
    o_piece.probe        = '0;
  end

  assign o_piece_valid = active_r;
  assign o_piece_first = first_r;
  assign o_piece_last  = (left_r == piece_cnt_t'(1));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_piece_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_piece_valid && !i_piece_take) |=> (o_piece_valid && $stable(o_piece)));
  a_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_piece_take |-> o_piece_valid);
  a_row_piece  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_piece_valid && row_r) |-> ((block_r == '0) && (left_r == piece_cnt_t'(1))));
  a_push_room  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> !o_full);
`endif
// verilog_format: on

endmodule
