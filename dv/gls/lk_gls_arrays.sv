// The testbench's cache array accesses, passed on to the RTL cache beside the netlist

module lk_gls_arrays;

  localparam int ROW_BITS = 256;

  function automatic logic [ROW_BITS-1:0] data_read(int bank, int way, int row);
    return tb_ifu.u_dut.u_rtl.u_icache.u_tb_arrays.data_read(bank, way, row);
  endfunction

  function automatic void data_write(int bank, int way, int row, logic [ROW_BITS-1:0] value);
    tb_ifu.u_dut.u_rtl.u_icache.u_tb_arrays.data_write(bank, way, row, value);
  endfunction

  function automatic logic [ROW_BITS-1:0] tag_read(int bank, int row);
    return tb_ifu.u_dut.u_rtl.u_icache.u_tb_arrays.tag_read(bank, row);
  endfunction

  function automatic void tag_write(int bank, int row, logic [ROW_BITS-1:0] value);
    tb_ifu.u_dut.u_rtl.u_icache.u_tb_arrays.tag_write(bank, row, value);
  endfunction

endmodule
