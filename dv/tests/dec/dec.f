rtl/pkg/lk_pkg.sv
-f rtl/common.f
rtl/units/lk_dec_rvc.sv
rtl/units/lk_dec_lane.sv
rtl/units/lk_dec.sv
dv/tests/dec/lk_dec_model.sv
dv/tests/dec/tb_lk_dec.sv
