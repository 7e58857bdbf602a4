// =============================================================================
// cou_cov_bind.sv : bind statements of the cover modules
// =============================================================================

// ---------------------------------------------------------------------------
// Channel top and pseudo-channel back ends
// ---------------------------------------------------------------------------
bind cou_hbmc cou_cov_hbmc u_cov_hbmc (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_axi_awvalid    (i_axi_awvalid),
    .i_axi_wvalid     (i_axi_wvalid),
    .i_axi_arvalid    (i_axi_arvalid),
    .i_axi_rready     (i_axi_rready),
    .i_axi_bready     (i_axi_bready),
    .i_axi_rvalid     (o_axi_rvalid),
    .i_axi_bvalid     (o_axi_bvalid),
    .i_apb_pready     (o_apb_pready),
    .i_apb_pslverr    (o_apb_pslverr),
    .i_col_pending    (col_pending),
    .i_row_pending    (row_pending),
    .i_qos_cfg        (qos_cfg),
    .i_arb_req_valid  (arb_req_valid),
    .i_arb_req        (arb_req),
    .i_vba_block      (vba_block),
    .i_phy_cmd_valid  (o_phy_cmd_valid),
    .i_phy_cmd_kind   (o_phy_cmd_kind),
    .i_phy_cmd_bank   (o_phy_cmd_bank),
    .i_train_busy     (train_busy),
    .i_init_done      (init_done),
    .i_rd_inflight    (rd_inflight),
    .i_sw_phyctl_valid(sw_phyctl_valid),
    .i_phyctl_valid   (o_phyctl_valid),
    .i_phyctl_pc      (o_phyctl_pc),
    .i_phyctl_sel     (o_phyctl_sel)
);

bind cou_hbmc_pc cou_cov_pc u_cov_pc (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_ecc_en          (i_ecc_en),
    .i_adm_valid       (i_adm_valid),
    .i_adm             (i_adm),
    .i_ref_cmd         (ref_cmd),
    .i_ref_grant       (ref_grant),
    .i_ref_bank_need   (ref_bank_need),
    .i_ref_bank_block  (ref_bank_block),
    .i_vba_block       (o_vba_block),
    .i_ref_shadow      (o_ref_shadow),
    .i_ref_postpone_inc(o_ref_postpone_inc),
    .i_ref_forced_inc  (o_ref_forced_inc),
    .i_swept           (swept),
    .i_col_cmd         (col_cmd),
    .i_col_grant       (col_grant),
    .i_rg_col_cmd      (rg_col_cmd),
    .i_rg_col_grant    (rg_col_grant),
    .i_rb_valid        (o_rb_valid),
    .i_rb_err          (o_rb_err),
    .i_ecc_event       (o_ecc_event),
    .i_rmw_valid       (rmw_valid),
    .i_rmw_bad         (rmw_bad),
    .i_phy_cmd_valid   (o_phy_cmd_valid),
    .i_phy_cmd_kind    (o_phy_cmd_kind)
);

// ---------------------------------------------------------------------------
// Front end
// ---------------------------------------------------------------------------
bind cou_axi_port cou_cov_port u_cov_port (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_partition(i_partition),
    .i_awvalid  (i_awvalid),
    .i_awready  (o_awready),
    .i_awaddr   (i_awaddr),
    .i_awlen    (i_awlen),
    .i_awsize   (i_awsize),
    .i_awburst  (i_awburst),
    .i_awuser   (i_awuser),
    .i_arvalid  (i_arvalid),
    .i_arready  (o_arready),
    .i_araddr   (i_araddr),
    .i_arlen    (i_arlen),
    .i_arsize   (i_arsize),
    .i_arburst  (i_arburst),
    .i_aruser   (i_aruser),
    .i_bvalid   (o_bvalid),
    .i_bready   (i_bready),
    .i_bresp    (o_bresp),
    .i_rvalid   (o_rvalid),
    .i_rready   (i_rready),
    .i_rresp    (o_rresp),
    .i_rb_valid (i_rb_valid),
    .i_rb_err   (i_rb_err)
);

bind cou_axi_port_fifo cou_cov_fifo u_cov_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_pop  (i_pop),
    .i_empty(o_empty),
    .i_full (o_full)
);

bind cou_qos_arb cou_cov_excl u_cov_excl (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_train_active(i_train_active),
    .i_req_valid   (i_req_valid),
    .i_head_row    (head_row),
    .i_head_write  (head_write),
    .i_grant       (grant),
    .i_class       (head_class),
    .i_col_held    (col_held_nxt)
);

bind cou_qos_credit cou_cov_credit u_cov_credit (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_head_in_queue(i_head_in_queue),
    .i_ok           (o_ok),
    .i_resv         (o_resv)
);

// ---------------------------------------------------------------------------
// Back end queues
// ---------------------------------------------------------------------------
bind cou_col_sched cou_cov_col_queues u_cov_col_queues (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rd_full     (rd_full),
    .i_rd_valid    (rd_valid),
    .i_rd_urgent   (rd_urgent),
    .i_wr_full     (wr_full),
    .i_wr_valid    (wr_valid),
    .i_wr_urgent   (wr_urgent),
    .i_rmw_free_any(rmw_free_any),
    .i_drain       (drain_r),
    .i_dir_write   (dir_r)
);

bind cou_row_gen_queue cou_cov_row_queue #(
    .NUM_ENTRIES(NUM_ENTRIES)
) u_cov_row_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (valid_r),
    .i_vba       (vba_r),
    .i_older     (older_r),
    .i_pick      (o_pick),
    .i_promoted  (promoted),
    .i_block_wait(block_wait),
    .i_pending   (o_pending)
);

bind cou_row_gen_queue cou_cov_token #(
    .NUM_ENTRIES(NUM_ENTRIES)
) u_cov_token (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_token      (token_r),
    .i_pick       (o_pick),
    .i_can_reserve(can_reserve),
    .i_token_path (token_path),
    .i_col_held   (i_col_held)
);
