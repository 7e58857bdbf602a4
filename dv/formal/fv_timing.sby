[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_timing_pkg.sv cou_timing_load.sv cou_timing.sv cou_cmd_arb.sv fv_timing.sv --top fv_timing
prep -top fv_timing

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_timing_pkg.sv
../../rtl/cou_timing_load.sv
../../rtl/cou_timing.sv
../../rtl/cou_cmd_arb.sv
fv_timing.sv
