-f rtl/cou_hbmc.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/cou_tb_if.sv
dv/tb/cou_tb_pkg.sv
dv/tb/cou_row_wait_mon.sv
dv/tb/cou_bound_mon.sv
dv/tb/cou_share_mon.sv
dv/tb/cou_idle_pkg.sv
dv/tb/cou_idle_port.sv
dv/tb/cou_idle_mon.sv
dv/tb/cou_idle_bind.sv
dv/tb/tb_top.sv
-f dv/sva/cou_sva.f
