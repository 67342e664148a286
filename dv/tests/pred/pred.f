rtl/pkg/lk_pkg.sv
-f rtl/common.f
-f rtl/macros_sim.f
-f rtl/pred.f
dv/models/lk_pred_model.sv
dv/models/lk_pred_monitor.sv
dv/models/lk_upd_room_mon.sv
dv/tests/pred/tb_pred_pkg.sv
dv/tests/pred/tb_pred.sv
