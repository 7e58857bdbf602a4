[options]
mode cover
depth 50

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_secded_pkg.sv cou_maint_pkg.sv cou_drift_round.sv cou_drift.sv fv_drift.sv --top fv_drift
prep -top fv_drift
flatten
opt_clean

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_secded_pkg.sv
../../rtl/cou_maint_pkg.sv
../../rtl/cou_drift_round.sv
../../rtl/cou_drift.sv
fv_drift.sv
