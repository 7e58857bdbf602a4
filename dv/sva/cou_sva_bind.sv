// =============================================================================
// cou_sva_bind.sv : bind statements of the assertion modules
// =============================================================================

bind cou_row_gen cou_sva_row_gen #(
    .PC(PC)
) u_sva_row_gen (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_adm_valid       (i_adm_valid),
    .i_adm             (i_adm),
    .i_row_retire_valid(o_row_retire_valid),
    .i_row_retire_write(o_row_retire_write),
    .i_row_pending     (o_row_pending),
    .i_act_cmd         (o_act_cmd),
    .i_act_grant       (i_act_grant),
    .i_col_cmd         (o_col_cmd),
    .i_col_grant       (i_col_grant),
    .i_col_first       (o_col_first)
);
