rtl/cou_pkg.sv
rtl/cou_col_sched_age.sv
rtl/cou_col_sched_oldest.sv
rtl/cou_col_sched_rmw.sv
rtl/cou_col_sched_slots.sv
rtl/cou_col_sched_rdq.sv
rtl/cou_col_sched_wrq.sv
rtl/cou_col_sched_bank.sv
rtl/cou_col_sched_row.sv
rtl/cou_col_sched_offer.sv
rtl/cou_col_sched.sv
dv/unit/col_sched/tb_col_sched.sv
