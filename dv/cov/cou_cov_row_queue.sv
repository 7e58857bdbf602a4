// =============================================================================
// cou_cov_row_queue.sv : row command generator queue cover points
// =============================================================================

module cou_cov_row_queue
  import cou_pkg::*;
#(
    parameter int NUM_ENTRIES = 2 * ROW_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_ENTRIES-1:0] i_valid,
    input logic [   NUM_VBAS-1:0] i_full,
    input logic [   NUM_VBAS-1:0] i_pending
);

  c_row_queue_all_entries :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (&i_valid));
  c_row_queue_vba_two_rows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (|i_full));
  c_row_queue_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid != '0) ##1 (i_valid == '0));

endmodule
