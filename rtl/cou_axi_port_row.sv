// =============================================================================
// cou_axi_port_row.sv : row-write mask store and request emitter
// =============================================================================

module cou_axi_port_row
  import cou_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row burst taking the store
    input  logic i_claim,
    output logic o_busy,

    // Row pieces as they are written to the write buffer
    input  logic                        i_store_valid,
    input  logic                        i_store_pc,
    input  burst_t                      i_store_idx,
    input  axi_addr_t                   i_store_addr,
    input  logic      [WB_OFFSET_W-1:0] i_store_slot,
    input  axi_strb_t                   i_store_strb,
    output logic                        o_start,

    // Row request of the stored burst, or its column pieces
    output logic o_emit_valid,
    output logic o_emit_pc,
    output req_t o_emit_req,
    input  logic i_emit_go
);

  localparam int PAGE_W = 12;
  localparam int BLOCK_W = 6;

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [WB_OFFSET_W-1:0] wb_offset_t;

  word_mask_t                       en_r                [ROW_BEATS];
  word_mask_t                       partial_r           [ROW_BEATS];
  logic                             busy_r;
  logic                             active_r;
  logic                             any_partial_r;
  logic                             whole_r;
  logic                             store_partial;
  block_t                           block_r;
  logic                             pc_r;
  burst_t                           idx_r;
  logic       [AXI_ADDR_W-1:PAGE_W] page_r;
  wb_offset_t                       slot_r;
  block_t                           store_block;
  logic                             done;
  axi_addr_t                        emit_addr;
  block_t                           unused_store_offset;

  assign store_block         = i_store_addr[PAGE_W-1:BLOCK_W];
  assign unused_store_offset = i_store_addr[BLOCK_W-1:0];
  assign o_start             = i_store_valid && (store_block == '1);
  assign done                = i_emit_go && (whole_r || (block_r == '1));

  // Piece masks
  always_ff @(posedge i_clk) begin
    if (i_store_valid) begin
      for (int w = 0; w < NUM_WORDS; w++) begin
        en_r[store_block][w]      <= |i_store_strb[8*w+:8];
        partial_r[store_block][w] <= (|i_store_strb[8*w+:8]) && !(&i_store_strb[8*w+:8]);
      end
    end
  end

  // Partially strobed words
  always_comb begin
    store_partial = 1'b0;
    for (int w = 0; w < NUM_WORDS; w++) begin
      store_partial = store_partial || ((|i_store_strb[8*w+:8]) && !(&i_store_strb[8*w+:8]));
    end
  end

  // A burst with a partially strobed word is demoted to column pieces,
  // because the row path writes whole words and has no read-modify-write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_partial_r <= 1'b0;
    end else if (i_claim) begin
      any_partial_r <= 1'b0;
    end else if (i_store_valid) begin
      any_partial_r <= any_partial_r || store_partial;
    end
  end

  // Store ownership and emission
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      active_r <= 1'b0;
      whole_r  <= 1'b0;
    end else begin
      if (o_start) begin
        whole_r <= !(any_partial_r || store_partial);
      end
      if (i_claim) begin
        busy_r <= 1'b1;
      end else if (done) begin
        busy_r <= 1'b0;
      end
      if (o_start) begin
        active_r <= 1'b1;
      end else if (done) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_start) begin
      block_r <= '0;
      pc_r    <= i_store_pc;
      idx_r   <= i_store_idx;
      page_r  <= i_store_addr[AXI_ADDR_W-1:PAGE_W];
      slot_r  <= i_store_slot + wb_offset_t'(1);
    end else if (i_emit_go) begin
      block_r <= block_r + block_t'(1);
      slot_r  <= slot_r + wb_offset_t'(1);
    end
  end

  // Row request, or the column request of the current piece. Block 0 of the
  // page decodes to bank A of the VBA and column 0, and slot_r then holds the
  // first slot of the burst.
  assign emit_addr = {page_r, block_r, BLOCK_W'(0)};

  always_comb begin
    o_emit_req          = '0;
    o_emit_req.write    = 1'b1;
    o_emit_req.row      = whole_r;
    o_emit_req.bank     = addr_bank(emit_addr);
    o_emit_req.row_addr = addr_row(emit_addr);
    o_emit_req.col      = addr_col(emit_addr);
    o_emit_req.slot     = wb_base(req_id_t'(PORT)) | wb_slot_t'(slot_r);
    o_emit_req.burst    = idx_r;
    o_emit_req.probe    = '0;
    if (whole_r) begin
      o_emit_req.word_en      = '1;
      o_emit_req.word_partial = '0;
    end else begin
      o_emit_req.word_en      = en_r[block_r];
      o_emit_req.word_partial = partial_r[block_r];
    end
  end

  assign o_busy       = busy_r;
  assign o_emit_valid = active_r;
  assign o_emit_pc    = pc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_claim_free  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_claim |-> !busy_r);
  a_store_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_store_valid |-> (busy_r && !active_r));
  a_go_valid    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_emit_go |-> active_r);
  a_row_whole   : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_emit_valid && o_emit_req.row) |-> (block_r == '0));
`endif
// verilog_format: on

endmodule
