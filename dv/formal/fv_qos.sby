[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
!sed -E -e 's/^( *localparam int DEFICIT_W = )16;/\17;/' -e 's/^( *localparam int AGE_W = )12;/\11;/' -e 's/^( *localparam int (WEIGHT|QUANTUM)_W = )8;/\12;/' -e 's/^( *localparam int ROW_KEEP_LIMIT = )128;/\14;/' cou_pkg.sv > cou_pkg_small.sv
!grep -Eq '^ *localparam int DEFICIT_W = 7;' cou_pkg_small.sv
!grep -Eq '^ *localparam int AGE_W = 1;' cou_pkg_small.sv
!grep -Eq '^ *localparam int WEIGHT_W = 2;' cou_pkg_small.sv
!grep -Eq '^ *localparam int QUANTUM_W = 2;' cou_pkg_small.sv
!grep -Eq '^ *localparam int ROW_KEEP_LIMIT = 4;' cou_pkg_small.sv
read_slang -DSYNTHESIS cou_pkg_small.sv cou_qos_credit.sv cou_qos_excl.sv cou_qos_arb.sv cou_qos_deficit.sv cou_qos.sv fv_qos.sv --top fv_qos -G WAIT_W=10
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
