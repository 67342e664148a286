rtl/pkg/lk_pkg.sv
-f rtl/common.f
-f rtl/macros_sim.f
rtl/pkg/lk_ftq_pkg.sv
rtl/units/lk_ftq_store.sv
rtl/units/lk_ftq_probe.sv
rtl/units/lk_ftq_ptr.sv
rtl/units/lk_ftq_redirect.sv
rtl/units/lk_ftq_retire.sv
rtl/units/lk_ftq.sv
dv/tests/ftq/tb_ftq.sv
dv/formal/lk_ftq_props.sv
dv/formal/lk_ftq_bind.sv
