rtl/pkg/lk_pkg.sv
-f rtl/common.f
-f rtl/macros_sim.f
rtl/units/lk_bp_sel_table.sv
dv/tests/sel_table/tb_sel_table.sv
