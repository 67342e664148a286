rtl/pkg/lk_pkg.sv
dv/bfm/lk_l2tlb_bfm.sv
dv/tests/l2tlb/tb_lk_l2tlb_bfm.sv
