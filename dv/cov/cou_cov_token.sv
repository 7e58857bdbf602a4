// =============================================================================
// cou_cov_token.sv : aged-row token cover points
// =============================================================================

module cou_cov_token
  import cou_pkg::*;
#(
    parameter int NUM_ENTRIES = ROW_QUEUE_N
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_ENTRIES-1:0] i_token,
    input logic [NUM_ENTRIES-1:0] i_pick,
    input logic [NUM_ENTRIES-1:0] i_can_reserve,
    input logic [NUM_ENTRIES-1:0] i_token_path,
    input logic [   NUM_VBAS-1:0] i_col_held
);

  c_token_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_token);
  c_token_holder_chosen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_token & i_pick));
  c_token_lost_reserve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_token & ~i_can_reserve));
  c_token_follower_chosen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_pick & i_token_path & ~i_token));
  c_token_beside_held_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_col_held && |(i_token & i_pick));

endmodule
