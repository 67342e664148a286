rtl/pkg/lk_pkg.sv
rtl/pkg/lk_icache_pkg.sv
-f rtl/common.f
-f rtl/macros_sim.f
rtl/units/lk_icache_data.sv
rtl/units/lk_icache_meta.sv
rtl/units/lk_icache_fill.sv
rtl/units/lk_icache_queue.sv
rtl/units/lk_icache_check.sv
rtl/units/lk_icache_miss.sv
rtl/units/lk_icache.sv
dv/tb/lk_icache_arrays.sv
dv/tests/icache/tb_lk_icache_pkg.sv
dv/tests/icache/tb_lk_icache_tlb.sv
dv/tests/icache/tb_lk_icache_axi.sv
dv/tests/icache/tb_lk_icache.sv
dv/formal/lk_icache_fill_props.sv
dv/formal/lk_icache_fill_bind.sv
