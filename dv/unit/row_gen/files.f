rtl/cou_pkg.sv
rtl/cou_row_gen_queue.sv
rtl/cou_row_gen.sv
dv/unit/timing/tb_timing_model_pkg.sv
+incdir+dv/unit/row_gen
dv/unit/row_gen/tb_row_gen.sv
