rtl/pkg/lk_pkg.sv
rtl/pkg/lk_align_pkg.sv
rtl/units/lk_align_predecode.sv
rtl/units/lk_align_start.sv
rtl/units/lk_align_check.sv
rtl/units/lk_align_buf.sv
rtl/units/lk_align.sv
dv/tests/align/tb_lk_align_pkg.sv
dv/tests/align/tb_lk_align.sv
