// =============================================================================
// cou_cov_col_queues.sv : column scheduler queue and pool cover points
// =============================================================================

module cou_cov_col_queues
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_rd_full,
    input logic [RD_ENTRIES-1:0] i_rd_valid,
    input logic [RD_ENTRIES-1:0] i_rd_urgent,
    input logic                  i_wr_full,
    input logic [WR_ENTRIES-1:0] i_wr_valid,
    input logic [WR_ENTRIES-1:0] i_wr_urgent,
    input logic                  i_rmw_free_any,
    input logic                  i_drain,
    input logic                  i_dir_write
);

  // ===========================================================================
  // Full and empty
  // ===========================================================================
  c_col_read_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_full);
  c_col_read_queue_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_valid != '0) ##1 (i_rd_valid == '0));
  c_col_write_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_full);
  c_col_write_queue_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_valid != '0) ##1 (i_wr_valid == '0));
  c_col_rmw_pool_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_rmw_free_any);

  // ===========================================================================
  // Write drain and urgency
  // ===========================================================================
  c_col_write_drain_watermark :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain && i_dir_write);
  c_col_write_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_urgent != '0));
  c_col_write_urgent_in_read_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_urgent != '0) && !i_dir_write);
  c_col_read_urgent_in_write_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_urgent != '0) && i_dir_write);

endmodule
