// Stand-in for a unit inside lk_ifu whose signals the top-level testbench reads by name

module lk_gls_probe
  import lk_pkg::*;
(
    input pred_block_t   [1:0] i_p2_pred,
    input ftq_idx_t            o_wr_idx,
    input logic                o_stall,
    input ras_top_t            o_ras_top,
    input p0_lookup_t          o_p2,
    input hist_snap_t    [1:0] o_p2_snap,
    input logic                o_pred_enable,
    input logic                o_l0_enable,
    input logic                o_dual_enable,
    input logic                o_retire_ready,
    input int_redirect_t       i_align_redirect,
    input int_redirect_t       i_dec_redirect,
    input redirect_t           o_redirect,
    input dir_update_t         o_dir_upd,
    input btb_update_t         o_btb_upd,
    input ind_update_t         o_ind_upd,
    input sel_write_t          o_sel_upd,
    input l0_write_t           i_l0_write,
    input sel_entry_t    [1:0] o_sel,
    input p2_correct_t         o_correct,
    input sel_write_t          o_sel_write
);

endmodule
