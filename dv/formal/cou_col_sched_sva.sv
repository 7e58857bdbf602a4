// =============================================================================
// cou_col_sched_sva.sv : every admitted entry issued once, never lost
// =============================================================================

module cou_col_sched_sva
  import cou_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_rd_alloc,
  input logic                  i_wr_alloc,
  input logic [RD_ENTRIES-1:0] i_rd_valid,
  input logic [WR_ENTRIES-1:0] i_wr_valid,
  input logic [RD_ENTRIES-1:0] i_rd_issue,
  input logic [WR_ENTRIES-1:0] i_wr_issue
);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // An admission takes exactly one free entry
  a_rd_alloc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_alloc |=> ($countones(
      i_rd_valid & ~$past(i_rd_valid)
  ) == 1));
  a_rd_alloc_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_alloc |=> ((i_rd_valid & ~$past(
      i_rd_valid
  )) == '0));
  a_wr_alloc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_alloc |=> ($countones(
      i_wr_valid & ~$past(i_wr_valid)
  ) == 1));
  a_wr_alloc_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_alloc |=> ((i_wr_valid & ~$past(
      i_wr_valid
  )) == '0));

  // An entry is issued at most once per cycle, and only while valid
  a_rd_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_rd_issue
  ) && ((i_rd_issue & ~i_rd_valid) == '0));
  a_wr_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_wr_issue
  ) && ((i_wr_issue & ~i_wr_valid) == '0));

  // An entry stays until it is issued, and leaves when it is
  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_rd
    a_rd_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid[e] && !i_rd_issue[e]) |=> i_rd_valid[e]);
    a_rd_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_issue[e] |=> !i_rd_valid[e]);
  end

  for (genvar j = 0; j < WR_ENTRIES; j++) begin : g_wr
    a_wr_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid[j] && !i_wr_issue[j]) |=> i_wr_valid[j]);
    a_wr_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_issue[j] |=> !i_wr_valid[j]);
  end

endmodule

bind cou_col_sched cou_col_sched_sva u_once_sva (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_rd_alloc(rd_alloc),
    .i_wr_alloc(wr_alloc),
    .i_rd_valid(rd_valid),
    .i_wr_valid(wr_valid),
    .i_rd_issue(rd_issue),
    .i_wr_issue(wr_issue)
);
