rtl/cou_pkg.sv
rtl/cou_secded_pkg.sv
rtl/cou_ram_1r1w.sv
rtl/cou_sync_2ff.sv
rtl/cou_addr_map.sv
rtl/cou_axi_port_fifo.sv
rtl/cou_axi_port_beat.sv
rtl/cou_axi_port_row.sv
rtl/cou_axi_port_accept.sv
rtl/cou_axi_port_split.sv
rtl/cou_axi_port_rsv.sv
rtl/cou_axi_port_rout.sv
rtl/cou_axi_port_rd.sv
rtl/cou_axi_port_wr.sv
rtl/cou_axi_port.sv
rtl/cou_qos_credit.sv
rtl/cou_qos_excl.sv
rtl/cou_qos_arb.sv
rtl/cou_qos_deficit.sv
rtl/cou_qos.sv
rtl/cou_col_sched_age.sv
rtl/cou_col_sched_oldest.sv
rtl/cou_col_sched_slots.sv
rtl/cou_col_sched_rdq.sv
rtl/cou_col_sched_wrq.sv
rtl/cou_col_sched_rmw.sv
rtl/cou_col_sched_bank.sv
rtl/cou_col_sched_row.sv
rtl/cou_col_sched_offer.sv
rtl/cou_col_sched.sv
rtl/cou_timing_pkg.sv
rtl/cou_timing_load.sv
rtl/cou_timing_ref.sv
rtl/cou_timing_bank.sv
rtl/cou_timing_bus.sv
rtl/cou_timing.sv
rtl/cou_timing_check.sv
rtl/cou_row_gen_queue.sv
rtl/cou_row_gen.sv
rtl/cou_refresh.sv
rtl/cou_cmd_arb.sv
rtl/cou_phy_if.sv
rtl/cou_secded_enc.sv
rtl/cou_secded_dec.sv
rtl/cou_wbuf.sv
rtl/cou_rdpath.sv
rtl/cou_maint_pkg.sv
rtl/cou_maint_port.sv
rtl/cou_train_window.sv
rtl/cou_train_store.sv
rtl/cou_train.sv
rtl/cou_drift_round.sv
rtl/cou_drift.sv
rtl/cou_maint.sv
rtl/cou_apb_cdc.sv
rtl/cou_regs_pkg.sv
rtl/cou_regs_cfg.sv
rtl/cou_regs_status.sv
rtl/cou_regs_port_stats.sv
rtl/cou_regs.sv
rtl/cou_hbmc_pc.sv
rtl/cou_hbmc.sv
