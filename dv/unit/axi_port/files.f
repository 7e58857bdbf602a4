rtl/cou_pkg.sv
rtl/cou_ram_1r1w.sv
rtl/cou_addr_map.sv
rtl/cou_axi_port_fifo.sv
rtl/cou_axi_port_beat.sv
rtl/cou_axi_port_accept.sv
rtl/cou_axi_port_split.sv
rtl/cou_axi_port_rsv.sv
rtl/cou_axi_port_rout.sv
rtl/cou_axi_port_rd.sv
rtl/cou_axi_port_row.sv
rtl/cou_axi_port_wr.sv
rtl/cou_axi_port.sv
dv/unit/axi_port/tb_axi_port_model.sv
dv/unit/axi_port/tb_axi_port.sv
