// Top-level testbench of the synthesized lk_ifu netlist, with no RTL of the design beside it

module tb_ifu_gate;
  import lk_pkg::*;

  `include "lk_tb_driver.svh"

  // Unknown values at the start, at the end of each reset and out of reset
  lk_gate_x_mon u_x_mon (.ports(ports));

  lk_gate_start u_start ();

endmodule
