[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!sed -E -e 's/^( *localparam int ROW_BEATS = )64;/\14;/' -e 's/^( *localparam int ROW_ENTRIES = )4;/\12;/' -e 's/^( *localparam int WEIGHT_W = )8;/\12;/' cou_pkg.sv > cou_pkg_small.sv
!grep -Eq '^ *localparam int ROW_BEATS = 4;' cou_pkg_small.sv
!grep -Eq '^ *localparam int ROW_ENTRIES = 2;' cou_pkg_small.sv
!grep -Eq '^ *localparam int WEIGHT_W = 2;' cou_pkg_small.sv
read_slang -DSYNTHESIS cou_pkg_small.sv cou_row_gen_queue.sv cou_row_gen.sv fv_row_gen.sv --top fv_row_gen
prep -top fv_row_gen
flatten
opt_clean

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_row_gen_queue.sv
../../rtl/cou_row_gen.sv
fv_row_gen.sv
