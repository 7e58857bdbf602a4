[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
!sed -E 's/^( *localparam int ROW_BEATS = )64;/\18;/' cou_pkg.sv > cou_pkg_small.sv
!grep -Eq '^ *localparam int ROW_BEATS = 8;' cou_pkg_small.sv
read_slang -DSYNTHESIS cou_pkg_small.sv cou_row_gen_queue.sv cou_row_gen.sv fv_row_gen.sv --top fv_row_gen -G LIVE=1 -G LIVE_BOUND=511
prep -top fv_row_gen
flatten
opt_clean

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_row_gen_queue.sv
../../rtl/cou_row_gen.sv
fv_row_gen.sv
