// langkawi-ifu top level: connects the predictor, the FTQ and the fetch pipeline
module lk_ifu
  import lk_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [XLEN-1:0] i_boot_pc,

    // Back-end redirect
    input logic         i_redirect_valid,
    input be_redirect_t i_redirect,

    // Retire: youngest block whose instructions have all retired
    input logic     i_retire_valid,
    input ftq_idx_t i_retire_ftq,

    // CSR write
    input logic       i_csr_valid,
    input csr_write_t i_csr,

    // Micro-ops to rename
    output uop_t [DEC_WIDTH-1:0] o_uop,
    output logic [DEC_WIDTH-1:0] o_uop_valid,
    input  logic                 i_uop_ready,

    // AXI4 read master
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // L2 TLB
    output logic        o_l2tlb_req_valid,
    input  logic        i_l2tlb_req_ready,
    output l2tlb_req_t  o_l2tlb_req,
    input  logic        i_l2tlb_resp_valid,
    input  l2tlb_resp_t i_l2tlb_resp,

    // Event pulses
    output events_t o_events
);

  // Redirect and restart
  redirect_t                      redirect;
  logic                           icache_arvalid;
  restart_t                       restart;
  priv_e                          priv;
  int_redirect_t                  dec_redirect;
  int_redirect_t                  align_redirect;

  // Predictor pipeline
  p0_lookup_t                     p0;
  hist_snap_t    [           1:0] p0_snap;
  p0_lookup_t                     p1;
  p0_lookup_t                     p2;
  hist_snap_t    [           1:0] p2_snap;
  l0_result_t                     p2_claim;
  logic                           l0_enable;
  logic                           pred_enable;
  logic                           dual_enable;
  sel_entry_t    [           1:0] sel_entry;
  sel_write_t                     sel_write;
  logic                           sel_hold;
  sel_write_t                     sel_upd;
  logic                           prefetch_enable;
  l0_result_t                     l0;
  l0_write_t                      l0_write;
  logic                           l0_claim;
  logic                           l0_lone;
  btb_result_t   [           1:0] btb_result;
  logic          [           1:0] btb_result_valid;
  dir_pred_t     [           1:0] dir_pred;
  logic          [           1:0] dir_pred_valid;
  ind_result_t   [           1:0] ind_result;
  ras_top_t                       ras_top;
  ras_spec_op_t  [           1:0] ras_spec_op;
  ras_recover_t                   ras_recover;
  ras_bad_t                       ras_bad_restart;
  restart_c2_t                    restart_c2;
  restart_rd_t                    restart_read;
  ras_commit_t   [           1:0] ras_commit;
  pred_block_t   [           1:0] p2_pred;
  p2_correct_t                    p2_correct;

  // FTQ
  logic                           ftq_stall;
  logic                           ftq_restart_ok;
  ftq_idx_t                       ftq_wr_idx;
  ftq_recover_t                   ftq_hist_rd;
  retire_block_t [           1:0] retire_block;
  logic                           retire_ready;
  fetch_req_t                     fetch_req;
  logic                           fetch_ready;
  probe_t                         probe;
  logic                           probe_ready;
  ftq_idx_t      [           1:0] align_rd_idx;
  ftq_pred_t     [           1:0] align_rd;
  align_actual_t [           1:0] align_actual;

  // Table updates
  dir_update_t                    dir_upd;
  btb_update_t                    btb_upd;
  ind_update_t                    ind_upd;
  logic                           dir_upd_room;
  logic                           btb_upd_room;
  logic                           ind_upd_room;
  walk_t                          walk;

  // Fetch path
  tlb_lookup_t   [ITLB_PORTS-1:0] tlb_lookup;
  tlb_result_t   [ITLB_PORTS-1:0] tlb_result;
  tlb_miss_t                      tlb_miss;
  logic                           tlb_miss_ready;
  logic                           satp_sv39;
  logic                           sv39;
  fetch_block_t  [           1:0] fetch_block;
  ftq_idx_t      [           1:0] fetch_next_ftq;
  logic                           block_ready;
  inst_t         [ DEC_WIDTH-1:0] inst;
  logic          [ DEC_WIDTH-1:0] inst_valid;
  logic                           inst_ready;
  axi_ar_t                        axi_ar;
  axi_r_t                         axi_r;

  // Events
  logic                           ev_override;
  logic                           ev_misselect;
  logic                           ev_redirect_be;
  logic                           ev_redirect_dec;
  logic                           ev_redirect_align;
  logic                           ev_icache_miss;
  logic                           ev_bank_conflict;
  logic                           ev_itlb_miss;
  logic                           ev_parity;

  lk_hist u_hist (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_boot_pc          (i_boot_pc),
      .i_be_redirect_valid(i_redirect_valid),
      .i_be_redirect      (i_redirect),
      .i_dec_redirect     (dec_redirect),
      .i_align_redirect   (align_redirect),
      .o_redirect         (redirect),
      .o_restart          (restart),
      .o_restart_read     (restart_read),
      .o_priv             (priv),
      .i_satp_sv39        (satp_sv39),
      .i_csr_valid        (i_csr_valid),
      .i_csr              (i_csr),
      .o_p0               (p0),
      .o_p0_snap          (p0_snap),
      .o_p1               (p1),
      .o_p2               (p2),
      .o_p2_snap          (p2_snap),
      .o_p2_claim         (p2_claim),
      .o_l0_enable        (l0_enable),
      .o_pred_enable      (pred_enable),
      .o_dual_enable      (dual_enable),
      .o_prefetch_enable  (prefetch_enable),
      .i_l0               (l0),
      .i_p2_correct       (p2_correct),
      .i_p2_pred          (p2_pred),
      .i_sel_hold         (sel_hold),
      .i_restart_c2       (restart_c2),
      .i_ftq_stall        (ftq_stall),
      .i_ftq_restart_ok   (ftq_restart_ok),
      .i_ftq_wr_idx       (ftq_wr_idx),
      .i_ftq_rd           (ftq_hist_rd),
      .i_retire           (retire_block),
      .o_retire_ready     (retire_ready),
      .o_dir_upd          (dir_upd),
      .o_btb_upd          (btb_upd),
      .o_ind_upd          (ind_upd),
      .i_dir_room         (dir_upd_room),
      .i_btb_room         (btb_upd_room),
      .i_ind_room         (ind_upd_room),
      .o_sel_upd          (sel_upd),
      .o_walk             (walk),
      .o_ras_recover      (ras_recover),
      .o_ras_bad_restart  (ras_bad_restart),
      .o_ras_commit       (ras_commit),
      .o_ev_redirect_be   (ev_redirect_be),
      .o_ev_redirect_dec  (ev_redirect_dec),
      .o_ev_redirect_align(ev_redirect_align)
  );

  lk_btb u_btb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_p0       (p0),
      .i_p1       (p1),
      .i_l0_enable(l0_enable),
      .o_l0       (l0),
      .i_l0_write (l0_write),
      .i_l0_claim (l0_claim),
      .i_l0_lone  (l0_lone),
      .i_corrected(p2_correct.valid),
      .o_p1_result(btb_result),
      .o_p1_valid (btb_result_valid),
      .i_upd      (btb_upd),
      .o_upd_room (btb_upd_room),
      .i_walk     (walk)
  );

  lk_bp_dir u_bp_dir (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_p0      (p0),
      .i_p0_snap (p0_snap),
      .o_p1_dir  (dir_pred),
      .o_p1_valid(dir_pred_valid),
      .i_upd     (dir_upd),
      .o_upd_room(dir_upd_room),
      .i_walk    (walk)
  );

  lk_ras_ind u_ras_ind (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_p0          (p0),
      .i_p0_snap     (p0_snap),
      .o_ind         (ind_result),
      .o_ras_top     (ras_top),
      .i_spec_op     (ras_spec_op),
      .i_recover     (ras_recover),
      .i_bad_restart (ras_bad_restart),
      .i_commit      (ras_commit),
      .i_ind_upd     (ind_upd),
      .o_ind_upd_room(ind_upd_room),
      .i_walk        (walk)
  );

  lk_bp_sel u_bp_sel (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_p0          (p0),
      .i_p0_snap     (p0_snap),
      .i_restart_read(restart_read),
      .o_restart_c2  (restart_c2),
      .i_p1          (p1),
      .i_p2          (p2),
      .i_p2_snap     (p2_snap),
      .i_p2_claim    (p2_claim),
      .i_pred_enable (pred_enable),
      .i_dual_enable (dual_enable),
      .i_p1_btb      (btb_result),
      .i_p1_btb_valid(btb_result_valid),
      .i_p1_dir      (dir_pred),
      .i_p1_dir_valid(dir_pred_valid),
      .i_ind         (ind_result),
      .i_ras_top     (ras_top),
      .i_ftq_wr_idx  (ftq_wr_idx),
      .i_sel_upd     (sel_upd),
      .i_walk        (walk),
      .o_pred        (p2_pred),
      .o_correct     (p2_correct),
      .o_l0_write    (l0_write),
      .o_l0_claim    (l0_claim),
      .o_l0_lone     (l0_lone),
      .o_ras_op      (ras_spec_op),
      .o_sel         (sel_entry),
      .o_sel_write   (sel_write),
      .o_sel_hold    (sel_hold),
      .o_ev_override (ev_override),
      .o_ev_misselect(ev_misselect)
  );

  lk_ftq u_ftq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_p2_pred        (p2_pred),
      .o_wr_idx         (ftq_wr_idx),
      .o_stall          (ftq_stall),
      .o_restart_ok     (ftq_restart_ok),
      .o_hist_rd        (ftq_hist_rd),
      .o_retire         (retire_block),
      .i_retire_ready   (retire_ready),
      .i_redirect       (redirect),
      .i_restart        (restart),
      .i_prefetch_enable(prefetch_enable),
      .o_fetch_req      (fetch_req),
      .i_fetch_ready    (fetch_ready),
      .o_probe          (probe),
      .i_probe_ready    (probe_ready),
      .i_align_rd_idx   (align_rd_idx),
      .o_align_rd       (align_rd),
      .i_align_actual   (align_actual),
      .i_retire_valid   (i_retire_valid),
      .i_retire_ftq     (i_retire_ftq)
  );

  lk_itlb u_itlb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_csr_valid    (i_csr_valid),
      .i_csr          (i_csr),
      .i_priv         (priv),
      .i_redirect     (redirect),
      .o_satp_sv39    (satp_sv39),
      .o_sv39         (sv39),
      .i_lookup       (tlb_lookup),
      .o_result       (tlb_result),
      .i_miss         (tlb_miss),
      .o_miss_ready   (tlb_miss_ready),
      .o_l2_req_valid (o_l2tlb_req_valid),
      .i_l2_req_ready (i_l2tlb_req_ready),
      .o_l2_req       (o_l2tlb_req),
      .i_l2_resp_valid(i_l2tlb_resp_valid),
      .i_l2_resp      (i_l2tlb_resp),
      .o_ev_miss      (ev_itlb_miss)
  );

  lk_icache u_icache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_redirect      (redirect),
      .i_restart       (restart),
      .i_fetch_req     (fetch_req),
      .o_fetch_ready   (fetch_ready),
      .i_probe         (probe),
      .o_probe_ready   (probe_ready),
      .o_tlb_lookup    (tlb_lookup),
      .i_tlb_result    (tlb_result),
      .o_tlb_miss      (tlb_miss),
      .i_tlb_miss_ready(tlb_miss_ready),
      .o_block         (fetch_block),
      .o_next_ftq      (fetch_next_ftq),
      .i_block_ready   (block_ready),
      .o_axi_arvalid   (icache_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_ar        (axi_ar),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready),
      .i_axi_r         (axi_r),
      .o_ev_miss       (ev_icache_miss),
      .o_ev_conflict   (ev_bank_conflict),
      .o_ev_parity     (ev_parity)
  );

  lk_align u_align (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_redirect   (redirect),
      .i_block      (fetch_block),
      .i_next_ftq   (fetch_next_ftq),
      .o_block_ready(block_ready),
      .o_ftq_rd_idx (align_rd_idx),
      .i_ftq_rd     (align_rd),
      .o_actual     (align_actual),
      .o_redirect   (align_redirect),
      .o_inst       (inst),
      .o_inst_valid (inst_valid),
      .i_inst_ready (inst_ready)
  );

  lk_dec u_dec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_redirect  (redirect),
      .i_restart   (restart),
      .i_sv39      (sv39),
      .i_inst      (inst),
      .i_inst_valid(inst_valid),
      .o_inst_ready(inst_ready),
      .o_redirect  (dec_redirect),
      .o_uop       (o_uop),
      .o_uop_valid (o_uop_valid),
      .i_uop_ready (i_uop_ready)
  );

  // Observation outputs, read only by the testbench
  logic unused_observation;
  assign unused_observation = ^{sel_entry, sel_write};

  // AXI fields
  assign o_axi_arid         = axi_ar.id;
  assign o_axi_araddr       = axi_ar.addr;
  assign o_axi_arlen        = axi_ar.len;
  assign o_axi_arsize       = axi_ar.size;
  assign o_axi_arburst      = axi_ar.burst;

  // AXI asks a master to hold ARVALID low while ARESETn is low, and the units close it only from
  // the cycle after i_rst_n is first sampled low. This one gate is the only logic that i_rst_n
  // reaches without a register.
  assign o_axi_arvalid      = i_rst_n && icache_arvalid;
  assign axi_r.id           = i_axi_rid;
  assign axi_r.data         = i_axi_rdata;
  assign axi_r.resp         = i_axi_rresp;
  assign axi_r.last         = i_axi_rlast;

  // Event pulses. The redirect events leave from registers, one cycle after arbitration,
  // because the back-end redirect valid fans out to thousands of flops and, taken straight to
  // an output, left no margin for the path through the IFU.
  // They are reset from a register, like every unit, so that a redirect that arrives
  // while the units are in reset and is ignored by them shows no event.
  logic rst_n_r;
  logic redirect_be_r;
  logic redirect_dec_r;
  logic redirect_align_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      redirect_be_r    <= 1'b0;
      redirect_dec_r   <= 1'b0;
      redirect_align_r <= 1'b0;
    end else begin
      redirect_be_r    <= ev_redirect_be;
      redirect_dec_r   <= ev_redirect_dec;
      redirect_align_r <= ev_redirect_align;
    end
  end

  assign o_events.misselect      = ev_misselect;
  assign o_events.override       = ev_override;
  assign o_events.redirect_be    = redirect_be_r;
  assign o_events.redirect_dec   = redirect_dec_r;
  assign o_events.redirect_align = redirect_align_r;
  assign o_events.icache_miss    = ev_icache_miss;
  assign o_events.itlb_miss      = ev_itlb_miss;
  assign o_events.parity         = ev_parity;
  assign o_events.bank_conflict  = ev_bank_conflict;

endmodule
