+incdir+dv/unit/regs
rtl/cou_pkg.sv
rtl/cou_regs_pkg.sv
rtl/cou_sync_2ff.sv
rtl/cou_apb_cdc.sv
rtl/cou_regs_port_stats.sv
rtl/cou_regs_cfg.sv
rtl/cou_regs_status.sv
rtl/cou_regs.sv
dv/unit/regs/tb_regs.sv
