[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_addr_map.sv fv_addr_map.sv --top fv_addr_map
prep -top fv_addr_map

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_addr_map.sv
fv_addr_map.sv
