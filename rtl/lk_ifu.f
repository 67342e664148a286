rtl/pkg/lk_pkg.sv
-f rtl/common.f
rtl/units/lk_hist.sv
rtl/units/lk_ftq.sv
rtl/units/lk_btb.sv
rtl/units/lk_bp_dir.sv
rtl/units/lk_bp_sel.sv
rtl/units/lk_ras_ind.sv
rtl/units/lk_itlb.sv
rtl/units/lk_icache.sv
rtl/units/lk_align.sv
rtl/units/lk_dec.sv
rtl/top/lk_ifu.sv
