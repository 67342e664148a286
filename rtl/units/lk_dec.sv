// Eight-wide RV64GC decode with compressed expansion and target check
module lk_dec
  import lk_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  redirect_t                 i_redirect,
  input  restart_t                  i_restart,
  input  logic                      i_sv39,
  input  inst_t [DEC_WIDTH-1:0]     i_inst,
  input  logic [DEC_WIDTH-1:0]      i_inst_valid,
  output logic                      o_inst_ready,
  output int_redirect_t             o_redirect,
  output uop_t [DEC_WIDTH-1:0]      o_uop,
  output logic [DEC_WIDTH-1:0]      o_uop_valid,
  input  logic                      i_uop_ready
);

endmodule
