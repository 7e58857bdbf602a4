rtl/cou_pkg.sv
rtl/cou_qos_credit.sv
rtl/cou_qos_excl.sv
rtl/cou_qos_arb.sv
rtl/cou_qos_deficit.sv
rtl/cou_qos.sv
dv/unit/qos_arb/qos_arb_model_pkg.sv
dv/unit/qos_arb/tb_qos_arb.sv
