// Fetch target queue of predicted pairs
module lk_ftq
  import lk_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // Predictor side
  input  pred_block_t [1:0]         i_p2_pred,
  output ftq_idx_t                  o_wr_idx,
  output logic                      o_stall,
  output logic                      o_restart_ok,
  input  ftq_idx_t                  i_hist_rd_idx,
  output ftq_recover_t              o_hist_rd,
  output retire_block_t [1:0]       o_retire,
  input  logic                      i_retire_ready,

  // Redirect and restart
  input  redirect_t                 i_redirect,
  input  restart_t                  i_restart,
  input  logic                      i_prefetch_enable,

  // Fetch side
  output fetch_req_t                o_fetch_req,
  input  logic                      i_fetch_ready,
  output probe_t                    o_probe,
  input  logic                      i_probe_ready,
  input  ftq_idx_t [1:0]            i_align_rd_idx,
  output ftq_pred_t [1:0]           o_align_rd,
  input  align_actual_t [1:0]       i_align_actual,

  // Back-end retire
  input  logic                      i_retire_valid,
  input  ftq_idx_t                  i_retire_ftq
);

endmodule
