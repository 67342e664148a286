rtl/pkg/lk_pkg.sv
-f rtl/common.f
-f rtl/macros_sim.f
-f rtl/pred.f
-f rtl/fetch.f
rtl/top/lk_ifu.sv
-f dv/tb_common.f
dv/tb/lk_branch_prof.sv
dv/tb/lk_icache_arrays.sv
dv/tb/lk_parity_inject.sv
dv/tb/lk_rate_mon.sv
dv/tb/lk_override_mon.sv
dv/tb/lk_fence_mon.sv
dv/tb/lk_recover_mon.sv
dv/tb/lk_reset_traffic_mon.sv
dv/models/lk_upd_room_mon.sv
dv/tb/tb_ifu.sv
-f dv/formal/formal.f
