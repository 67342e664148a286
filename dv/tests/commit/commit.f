rtl/pkg/lk_pkg.sv
dv/tb/lk_tb_pkg.sv
dv/tests/commit/tb_lk_commit_model.sv
