[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_qos_credit.sv cou_qos_arb.sv fv_qos.sv --top fv_qos
prep -top fv_qos
flatten
expose -cut w:u_arb.space_ok w:u_arb.in_use w:u_arb.resv_ok
opt_clean

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_qos_credit.sv
../../rtl/cou_qos_arb.sv
fv_qos.sv
