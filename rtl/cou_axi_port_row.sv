// =============================================================================
// cou_axi_port_row.sv : row-write mask store and piece emitter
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

    // Column pieces of the stored burst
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
  assign done                = i_emit_go && (block_r == '1);

  // Piece masks
  always_ff @(posedge i_clk) begin
    if (i_store_valid) begin
      for (int w = 0; w < NUM_WORDS; w++) begin
        en_r[store_block][w]      <= |i_store_strb[8*w+:8];
        partial_r[store_block][w] <= (|i_store_strb[8*w+:8]) && !(&i_store_strb[8*w+:8]);
      end
    end
  end

  // Store ownership and emission
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      active_r <= 1'b0;
    end else begin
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

  // Column request of the current piece
  assign emit_addr = {page_r, block_r, BLOCK_W'(0)};

  always_comb begin
    o_emit_req              = '0;
    o_emit_req.write        = 1'b1;
    o_emit_req.row          = 1'b0;
    o_emit_req.bank         = addr_bank(emit_addr);
    o_emit_req.row_addr     = addr_row(emit_addr);
    o_emit_req.col          = addr_col(emit_addr);
    o_emit_req.slot         = wb_base(req_id_t'(PORT)) | wb_slot_t'(slot_r);
    o_emit_req.burst        = idx_r;
    o_emit_req.word_en      = en_r[block_r];
    o_emit_req.word_partial = partial_r[block_r];
    o_emit_req.probe        = 1'b0;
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
`endif
// verilog_format: on

endmodule
