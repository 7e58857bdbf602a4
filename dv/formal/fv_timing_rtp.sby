[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
!sed -E 's/^( *localparam int RECOVERY_CYCLES = )320;/\18;/' cou_pkg.sv > cou_pkg_small.sv
!grep -Eq '^ *localparam int RECOVERY_CYCLES = 8;' cou_pkg_small.sv
read_slang -DSYNTHESIS cou_pkg_small.sv cou_timing_pkg.sv cou_timing_load.sv cou_timing_bank.sv cou_timing_bus.sv cou_timing.sv cou_timing_check.sv cou_cmd_arb.sv fv_timing.sv --top fv_timing -G T_MAX=4 -G RFC_MAX=8 -G WL_MAX=8 -G RL_MAX=10 -G RTP_COVERS_WR=1
prep -top fv_timing

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_timing_pkg.sv
../../rtl/cou_timing_load.sv
../../rtl/cou_timing_bank.sv
../../rtl/cou_timing_bus.sv
../../rtl/cou_timing.sv
../../rtl/cou_timing_check.sv
../../rtl/cou_cmd_arb.sv
fv_timing.sv
