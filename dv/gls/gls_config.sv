// Binds the testbench's lk_ifu to the gate-level stand-in and its netlist instance to the gate library

config gls_config;
  design work.tb_ifu;
  default liblist work gate;
  instance tb_ifu.u_dut use work.lk_ifu_gls;
  instance tb_ifu.u_dut.u_gate use gate.lk_ifu;
endconfig
