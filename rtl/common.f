rtl/common/lk_ram_shape_pkg.sv
rtl/common/lk_ram_1p.sv
rtl/common/lk_ram_2copy.sv
rtl/common/lk_rf_1r1w.sv
rtl/common/lk_ram_2copy_wbuf.sv
