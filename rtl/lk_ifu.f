rtl/pkg/lk_pkg.sv
-f rtl/common.f
-f rtl/pred.f
-f rtl/fetch.f
rtl/top/lk_ifu.sv
