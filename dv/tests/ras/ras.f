rtl/pkg/lk_pkg.sv
rtl/units/lk_ras_ind_stack.sv
dv/tests/ras/tb_lk_ras_stack.sv
