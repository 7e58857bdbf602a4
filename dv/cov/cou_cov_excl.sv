// =============================================================================
// cou_cov_excl.sv : head class cover points of the admission arbiter
// =============================================================================

module cou_cov_excl
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_train_active,

    input logic        [NUM_REQS-1:0] i_req_valid,
    input logic        [NUM_REQS-1:0] i_head_row,
    input logic        [NUM_REQS-1:0] i_head_write,
    input logic        [NUM_REQS-1:0] i_grant,
    input head_class_e [NUM_REQS-1:0] i_class,
    input logic        [NUM_VBAS-1:0] i_col_held
);

  logic [NUM_REQS-1:0] owned;
  logic [NUM_REQS-1:0] block;
  logic [NUM_REQS-1:0] token;
  logic [NUM_REQS-1:0] space;
  logic [NUM_REQS-1:0] keep;

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      owned[r] = i_req_valid[r] && (i_class[r] == HEAD_OWNED);
      block[r] = i_req_valid[r] && (i_class[r] == HEAD_BLOCK);
      token[r] = i_req_valid[r] && (i_class[r] == HEAD_TOKEN);
      space[r] = i_req_valid[r] && (i_class[r] == HEAD_SPACE);
      keep[r]  = i_req_valid[r] && (i_class[r] == HEAD_KEEP);
    end
  end

  // ===========================================================================
  // Holds by the row path
  // ===========================================================================
  c_excl_col_head_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |owned);
  c_excl_maint_head_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owned[MAINT_REQ]);
  c_excl_two_heads_same_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(owned | block | token) >= 2);
  c_excl_owned_then_granted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |owned ##1 |(i_grant & $past(owned)));
  c_excl_held_head_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_col_held);

  // ===========================================================================
  // Block order and token
  // ===========================================================================
  c_block_col_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(block & i_head_write));
  c_block_col_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(block & ~i_head_write));
  c_token_blocks_col :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |token);

  // ===========================================================================
  // Queue space
  // ===========================================================================
  c_space_row_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(space & i_head_row));
  c_space_during_training :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_train_active && space[MAINT_REQ]);
  c_keep_row_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |keep);
  c_keep_two_heads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(keep) >= 2);

endmodule
