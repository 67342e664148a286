// Stand-in for lk_icache under the name the testbench's parity checks use

module lk_gls_icache;

  lk_gls_arrays u_tb_arrays ();

endmodule
