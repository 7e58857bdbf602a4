// =============================================================================
// cou_cov_token.sv : aged-row token cover points
// =============================================================================

// The aged-row token of the architecture is not in this release, so these
// points have nothing to sample and stay at zero. They are kept so that the
// test plan's token cases appear in the coverage report as listed gaps, and
// they are to be bound to the token signals once the token is built.
module cou_cov_token (
    input logic i_clk,
    input logic i_rst_n
);

  logic token_held;
  logic token_blocks_col;

  assign token_held       = 1'b0;
  assign token_blocks_col = 1'b0;

  c_token_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) token_held);
  c_token_blocks_col :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) token_blocks_col);

endmodule
