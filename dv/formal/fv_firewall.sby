[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS cou_pkg.sv cou_ram_1r1w.sv cou_addr_map.sv cou_axi_port_fifo.sv cou_axi_port_accept.sv cou_axi_port_beat.sv cou_axi_port_row.sv cou_axi_port_split.sv cou_axi_port_rsv.sv cou_axi_port_rout.sv cou_axi_port_rd.sv cou_axi_port_wr.sv cou_axi_port.sv fv_firewall.sv --top fv_firewall
prep -top fv_firewall
flatten
opt_clean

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
fv_firewall.sv
