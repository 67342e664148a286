// L0 pair predictor and main target array
module lk_btb
  import lk_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  p0_lookup_t                i_p0,
  input  p0_lookup_t                i_p1,
  input  logic                      i_l0_enable,
  output l0_result_t                o_l0,
  input  l0_write_t                 i_l0_write,
  output btb_result_t [1:0]         o_result,
  input  btb_update_t               i_upd,
  input  walk_t                     i_walk
);

endmodule
