-f dv/tb.f
dv/gls/lk_gls_probe.sv
dv/gls/lk_gls_arrays.sv
dv/gls/lk_gls_icache.sv
dv/gls/lk_ifu_gls.sv
dv/gls/gls_config.sv
