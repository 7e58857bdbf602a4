[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_ram_1r1w.sv cou_addr_map.sv cou_axi_port_fifo.sv cou_axi_port_accept.sv cou_axi_port_beat.sv cou_axi_port_row.sv cou_axi_port_split.sv cou_axi_port_rsv.sv cou_axi_port_rout.sv cou_axi_port_rd.sv cou_axi_port_wr.sv cou_axi_port.sv fv_axi_rd_order.sv --top fv_axi_rd_order
prep -top fv_axi_rd_order
flatten
opt_mem
opt_clean
opt -keepdc -fast

[files]
../../rtl/cou_pkg.sv
../../rtl/cou_ram_1r1w.sv
../../rtl/cou_addr_map.sv
../../rtl/cou_axi_port_fifo.sv
../../rtl/cou_axi_port_accept.sv
../../rtl/cou_axi_port_beat.sv
../../rtl/cou_axi_port_row.sv
../../rtl/cou_axi_port_split.sv
../../rtl/cou_axi_port_rsv.sv
../../rtl/cou_axi_port_rout.sv
../../rtl/cou_axi_port_rd.sv
../../rtl/cou_axi_port_wr.sv
../../rtl/cou_axi_port.sv
fv_axi_rd_order.sv
