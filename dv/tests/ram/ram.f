-f rtl/macros_sim.f
-f rtl/common.f
dv/tests/ram/lk_ram_check_pkg.sv
dv/tests/ram/lk_ram_1p_check.sv
dv/tests/ram/lk_ram_2copy_check.sv
dv/tests/ram/lk_ram_2copy_wbuf_check.sv
dv/tests/ram/lk_rf_1r1w_check.sv
dv/tests/ram/tb_lk_ram.sv
