+incdir+dv/unit/datapath
rtl/cou_pkg.sv
rtl/cou_secded_pkg.sv
rtl/cou_ram_1r1w.sv
rtl/cou_secded_enc.sv
rtl/cou_secded_dec.sv
rtl/cou_wbuf.sv
rtl/cou_rdpath.sv
dv/unit/datapath/tb_datapath_ref_pkg.sv
dv/unit/datapath/tb_datapath.sv
