// Full prediction of each block in P2, L0 check and correction
module lk_bp_sel
  import lk_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  p0_lookup_t                    i_p2,
  input  hist_snap_t                    i_p2_snap,
  input  l0_result_t                    i_p2_claim,
  input  logic                          i_pred_enable,
  input  btb_result_t [1:0]             i_btb,
  input  logic [1:0][SLOTS-1:0][1:0]    i_ctr,
  input  ind_result_t [1:0]             i_ind,
  input  ras_top_t                      i_ras_top,
  input  ftq_idx_t                      i_ftq_wr_idx,
  output pred_block_t [1:0]             o_pred,
  output p2_correct_t                   o_correct,
  output l0_write_t                     o_l0_write,
  output ras_spec_op_t [1:0]            o_ras_op,
  output logic                          o_ev_override,
  output logic                          o_ev_misselect
);

endmodule
