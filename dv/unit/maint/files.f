rtl/cou_pkg.sv
rtl/cou_secded_pkg.sv
rtl/cou_maint_pkg.sv
rtl/cou_maint_port.sv
rtl/cou_train_window.sv
rtl/cou_train_store.sv
rtl/cou_train.sv
rtl/cou_drift_round.sv
rtl/cou_drift.sv
rtl/cou_maint.sv
dv/unit/maint/tb_maint_eye_pkg.sv
dv/unit/maint/tb_maint.sv
