// =============================================================================
// cou_idle_bind.sv : bind statements of the idle data-bus monitors
// =============================================================================

bind cou_hbmc_pc cou_idle_mon #(
    .PC(PC)
) u_idle_mon (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_timing       (i_timing),
    .i_issued       (issued),
    .i_col_cmd      (col_cmd),
    .i_col_grant    (col_grant),
    .i_rg_seq_active(rg_seq_active),
    .i_rg_col_valid (rg_col_cmd.valid),
    .i_ref_block    (ref_bank_block),
    .i_rd_valid     (u_col_sched.rd_valid),
    .i_rd_bank      (u_col_sched.rd_bank),
    .i_rd_row       (u_col_sched.rd_row),
    .i_rd_src       (u_col_sched.rd_src),
    .i_wr_valid     (u_col_sched.wr_valid),
    .i_wr_bank      (u_col_sched.wr_bank),
    .i_wr_row       (u_col_sched.wr_row),
    .i_wr_src       (u_col_sched.wr_src)
);

bind cou_axi_port cou_idle_port #(
    .PORT(PORT)
) u_idle_port (
    .i_clk    (i_clk),
    .i_arvalid(u_rd.i_arvalid),
    .i_arready(u_rd.o_arready),
    .i_ar_pc  (u_rd.i_ar_pc)
);
