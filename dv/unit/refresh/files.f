+incdir+dv/unit/refresh
rtl/cou_pkg.sv
rtl/cou_refresh.sv
dv/unit/refresh/tb_refresh_model_pkg.sv
dv/unit/refresh/tb_refresh.sv
