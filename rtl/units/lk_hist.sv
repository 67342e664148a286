// Pair register and source mux, speculative history, recovery, redirect arbitration, update queue
module lk_hist
  import lk_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic [XLEN-1:0]           i_boot_pc,

  // Redirect sources and arbitration
  input  logic                      i_be_redirect_valid,
  input  be_redirect_t              i_be_redirect,
  input  int_redirect_t             i_dec_redirect,
  input  int_redirect_t             i_align_redirect,
  output redirect_t                 o_redirect,
  output restart_t                  o_restart,
  output priv_e                     o_priv,
  input  logic                      i_satp_sv39,
  input  logic                      i_csr_valid,
  input  csr_write_t                i_csr,

  // Predictor pipeline
  output p0_lookup_t                o_p0,
  output hist_snap_t                o_p0_snap,
  output p0_lookup_t                o_p1,
  output p0_lookup_t                o_p2,
  output hist_snap_t                o_p2_snap,
  output l0_result_t                o_p2_claim,
  output logic                      o_l0_enable,
  output logic                      o_pred_enable,
  input  l0_result_t                i_l0,
  input  p2_correct_t               i_p2_correct,
  input  pred_block_t [1:0]         i_p2_pred,

  // FTQ
  input  logic                      i_ftq_stall,
  input  logic                      i_ftq_restart_ok,
  input  ftq_idx_t                  i_ftq_wr_idx,
  output ftq_idx_t                  o_ftq_rd_idx,
  input  ftq_recover_t              i_ftq_rd,
  input  retire_block_t [1:0]       i_retire,
  output logic                      o_retire_ready,

  // Table updates and reset walk
  output dir_update_t               o_dir_upd,
  output btb_update_t               o_btb_upd,
  output ind_update_t               o_ind_upd,
  output walk_t                     o_walk,
  output ras_recover_t              o_ras_recover,
  output ras_commit_t [1:0]         o_ras_commit,

  // Events
  output logic                      o_ev_redirect_be,
  output logic                      o_ev_redirect_dec,
  output logic                      o_ev_redirect_align
);

endmodule
