rtl/cou_pkg.sv
rtl/cou_timing_pkg.sv
rtl/cou_timing_load.sv
rtl/cou_timing_ref.sv
rtl/cou_timing_bank.sv
rtl/cou_timing_bus.sv
rtl/cou_timing.sv
rtl/cou_timing_check.sv
rtl/cou_cmd_arb.sv
rtl/cou_phy_if.sv
dv/unit/timing/tb_timing_model_pkg.sv
dv/unit/timing/tb_timing.sv
