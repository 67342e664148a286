rtl/pkg/lk_pkg.sv
dv/bfm/lk_axi_mem_bfm.sv
dv/tests/axi_mem/tb_lk_axi_mem_bfm.sv
