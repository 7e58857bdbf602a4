[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_row_gen_queue.sv cou_row_gen.sv fv_row_gen.sv --top fv_row_gen
prep -top fv_row_gen
flatten
opt_clean

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_row_gen_queue.sv
../../rtl/cou_row_gen.sv
fv_row_gen.sv
