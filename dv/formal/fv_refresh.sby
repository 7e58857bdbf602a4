[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_refresh.sv fv_refresh.sv --top fv_refresh
prep -top fv_refresh

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_refresh.sv
fv_refresh.sv
