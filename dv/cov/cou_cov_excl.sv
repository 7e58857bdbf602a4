// =============================================================================
// cou_cov_excl.sv : bank exclusion and claim cover points
// =============================================================================

module cou_cov_excl
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_train_active,

    input logic [NUM_REQS-1:0] i_req_valid,
    input logic [NUM_REQS-1:0] i_head_row,
    input logic [NUM_REQS-1:0] i_grant,
    input logic [NUM_REQS-1:0] i_excluded,
    input logic [NUM_REQS-1:0] i_claim_held,
    input logic [NUM_VBAS-1:0] i_col_claim,
    input logic [NUM_VBAS-1:0] i_row_claim
);

  logic [NUM_REQS-1:0] col_head;
  logic [NUM_REQS-1:0] row_head;

  assign col_head = i_req_valid & ~i_head_row;
  assign row_head = i_req_valid & i_head_row;

  // ===========================================================================
  // Exclusion of one path by the other
  // ===========================================================================
  c_excl_col_head_by_row_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(col_head & i_excluded));
  c_excl_row_head_by_col_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(row_head & i_excluded));
  c_excl_maint_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_excluded[MAINT_REQ]);
  c_excl_two_heads_same_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(i_excluded) >= 2);

  // ===========================================================================
  // Claims
  // ===========================================================================
  c_claim_by_col_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_col_claim);
  c_claim_by_row_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_row_claim);
  c_claim_holds_col_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(col_head & i_claim_held));
  c_claim_holds_row_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(row_head & i_claim_held));
  c_claim_during_training :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_train_active && i_excluded[MAINT_REQ]);
  c_excl_head_then_granted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(i_req_valid & i_excluded) ##1 |(i_grant & $past(i_excluded)));

endmodule
