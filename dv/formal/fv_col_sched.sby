[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_col_sched_age.sv cou_col_sched_oldest.sv cou_col_sched_slots.sv cou_col_sched_rdq.sv cou_col_sched_wrq.sv cou_col_sched_rmw.sv cou_col_sched_offer.sv cou_col_sched_bank.sv cou_col_sched_row.sv cou_col_sched.sv fv_col_sched.sv --top fv_col_sched
prep -top fv_col_sched
flatten
opt_clean

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_col_sched_age.sv
../../rtl/cou_col_sched_oldest.sv
../../rtl/cou_col_sched_slots.sv
../../rtl/cou_col_sched_rdq.sv
../../rtl/cou_col_sched_wrq.sv
../../rtl/cou_col_sched_rmw.sv
../../rtl/cou_col_sched_offer.sv
../../rtl/cou_col_sched_bank.sv
../../rtl/cou_col_sched_row.sv
../../rtl/cou_col_sched.sv
fv_col_sched.sv
