[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_qos_credit.sv cou_qos_excl.sv cou_qos_arb.sv cou_qos_deficit.sv cou_qos.sv fv_qos.sv --top fv_qos
prep -top fv_qos
flatten
expose -cut w:u_qos.g_arb[0].u_arb.space_ok w:u_qos.g_arb[0].u_arb.in_use w:u_qos.g_arb[0].u_arb.resv_ok w:u_qos.g_arb[1].u_arb.space_ok w:u_qos.g_arb[1].u_arb.in_use w:u_qos.g_arb[1].u_arb.resv_ok
opt_clean

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_qos_credit.sv
../../rtl/cou_qos_excl.sv
../../rtl/cou_qos_arb.sv
../../rtl/cou_qos_deficit.sv
../../rtl/cou_qos.sv
fv_qos.sv
