// Instruction boundaries, stitching, misfetch checks and the instruction buffer
module lk_align
  import lk_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  redirect_t                 i_redirect,
  input  fetch_block_t [1:0]        i_block,
  output logic                      o_block_ready,
  output ftq_idx_t [1:0]            o_ftq_rd_idx,
  input  ftq_pred_t [1:0]           i_ftq_rd,
  output align_actual_t [1:0]       o_actual,
  output int_redirect_t             o_redirect,
  output inst_t [DEC_WIDTH-1:0]     o_inst,
  output logic [DEC_WIDTH-1:0]      o_inst_valid,
  input  logic                      i_inst_ready
);

endmodule
