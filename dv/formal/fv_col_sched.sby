[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
!sed -E -e 's/^( *localparam int RD_ENTRIES = )64;/\18;/' -e 's/^( *localparam int RD_ENTRY_W = )6;/\13;/' -e 's/^( *localparam int WR_ENTRIES = )32;/\14;/' -e 's/^( *localparam int WR_ENTRY_W = )5;/\12;/' cou_pkg.sv > cou_pkg_small.sv
!grep -Eq '^ *localparam int RD_ENTRIES = 8;' cou_pkg_small.sv
!grep -Eq '^ *localparam int RD_ENTRY_W = 3;' cou_pkg_small.sv
!grep -Eq '^ *localparam int WR_ENTRIES = 4;' cou_pkg_small.sv
!grep -Eq '^ *localparam int WR_ENTRY_W = 2;' cou_pkg_small.sv
read_slang -DSYNTHESIS cou_pkg_small.sv cou_col_sched_age.sv cou_col_sched_oldest.sv cou_col_sched_slots.sv cou_col_sched_rdq.sv cou_col_sched_wrq.sv cou_col_sched_rmw.sv cou_col_sched_offer.sv cou_col_sched_bank.sv cou_col_sched_row.sv cou_col_sched.sv fv_col_sched.sv --top fv_col_sched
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
