-f rtl/macros_sim.f
-f rtl/common.f
rtl/units/lk_btb_way.sv
dv/tests/ram/lk_ram_check_pkg.sv
dv/tests/btb/tb_lk_btb_way.sv
