rtl/pkg/lk_icache_pkg.sv
rtl/pkg/lk_align_pkg.sv
rtl/units/lk_itlb_pmp.sv
rtl/units/lk_itlb.sv
rtl/units/lk_icache_data.sv
rtl/units/lk_icache_meta.sv
rtl/units/lk_icache_fill.sv
rtl/units/lk_icache_queue.sv
rtl/units/lk_icache_check.sv
rtl/units/lk_icache_miss.sv
rtl/units/lk_icache.sv
rtl/units/lk_align_predecode.sv
rtl/units/lk_align_start.sv
rtl/units/lk_align_check.sv
rtl/units/lk_align_buf.sv
rtl/units/lk_align.sv
rtl/units/lk_dec_rvc.sv
rtl/units/lk_dec_lane.sv
rtl/units/lk_dec.sv
