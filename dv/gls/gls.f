-f dv/tb_common.f
dv/gls/lk_gate_x_mon.sv
dv/gls/tb_ifu_gate.sv
