// =============================================================================
// cou_cov_fifo.sv : full and empty of one AXI port FIFO
// =============================================================================

module cou_cov_fifo (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic i_pop,
    input logic i_empty,
    input logic i_full
);

  c_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_full);
  c_fifo_full_push_blocked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_full && !i_pop ##1 i_full);
  c_fifo_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_empty ##1 i_empty);

endmodule
