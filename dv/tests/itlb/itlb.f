rtl/pkg/lk_pkg.sv
rtl/units/lk_itlb_pmp.sv
rtl/units/lk_itlb.sv
dv/tests/itlb/tb_lk_itlb.sv
dv/formal/lk_itlb_props.sv
dv/formal/lk_itlb_bind.sv
