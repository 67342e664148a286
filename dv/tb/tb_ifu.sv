// Top-level testbench of lk_ifu

module tb_ifu;
  import lk_pkg::*;
  import lk_pred_model::misselect_cause_e;

  localparam longint unsigned MEM_BASE = 64'h8000_0000;
  localparam int MEM_BYTES = 32'h0040_0000;

  // Top-level ports, shared with the monitors
  lk_ifu_ports ports ();

  logic             [XLEN-1:0] boot_pc;
  logic                        retire_valid;
  ftq_idx_t                    retire_ftq;
  logic                        refill_outstanding;
  logic                        tlb_outstanding;
  logic                        meet_ok;
  logic                        dropped_be;
  logic                        dropped_align;
  logic                        model_misselect;
  logic                        model_misselect_restart;
  logic                        model_misselect_history;
  misselect_cause_e            model_misselect_cause;

  // Clock
  initial ports.clk = 1'b0;
  always #1 ports.clk = !ports.clk;

  lk_ifu u_dut (
      .i_clk             (ports.clk),
      .i_rst_n           (ports.rst_n),
      .i_boot_pc         (boot_pc),
      .i_redirect_valid  (ports.redirect_valid),
      .i_redirect        (ports.redirect),
      .i_retire_valid    (retire_valid),
      .i_retire_ftq      (retire_ftq),
      .i_csr_valid       (ports.csr_valid),
      .i_csr             (ports.csr),
      .o_uop             (ports.uop),
      .o_uop_valid       (ports.uop_valid),
      .i_uop_ready       (ports.uop_ready),
      .o_axi_arvalid     (ports.arvalid),
      .i_axi_arready     (ports.arready),
      .o_axi_arid        (ports.ar.id),
      .o_axi_araddr      (ports.ar.addr),
      .o_axi_arlen       (ports.ar.len),
      .o_axi_arsize      (ports.ar.size),
      .o_axi_arburst     (ports.ar.burst),
      .i_axi_rvalid      (ports.rvalid),
      .o_axi_rready      (ports.rready),
      .i_axi_rid         (ports.r.id),
      .i_axi_rdata       (ports.r.data),
      .i_axi_rresp       (ports.r.resp),
      .i_axi_rlast       (ports.r.last),
      .o_l2tlb_req_valid (ports.tlb_req_valid),
      .i_l2tlb_req_ready (ports.tlb_req_ready),
      .o_l2tlb_req       (ports.tlb_req),
      .i_l2tlb_resp_valid(ports.tlb_resp_valid),
      .i_l2tlb_resp      (ports.tlb_resp),
      .o_events          (ports.events)
  );

  lk_axi_mem_bfm #(
      .MEM_BASE (MEM_BASE),
      .MEM_BYTES(MEM_BYTES)
  ) u_mem (
      .i_clk    (ports.clk),
      .i_rst_n  (ports.rst_n),
      .i_arvalid(ports.arvalid),
      .o_arready(ports.arready),
      .i_ar     (ports.ar),
      .o_rvalid (ports.rvalid),
      .i_rready (ports.rready),
      .o_r      (ports.r)
  );

  lk_l2tlb_bfm #(
      .MEM_BASE (MEM_BASE),
      .MEM_BYTES(MEM_BYTES),
      .PAGE_RULE(1'b1)
  ) u_l2tlb (
      .i_clk       (ports.clk),
      .i_rst_n     (ports.rst_n),
      .i_req_valid (ports.tlb_req_valid),
      .o_req_ready (ports.tlb_req_ready),
      .i_req       (ports.tlb_req),
      .o_resp_valid(ports.tlb_resp_valid),
      .o_resp      (ports.tlb_resp)
  );

  lk_be_bfm #(
      .MEM_BASE (MEM_BASE),
      .MEM_BYTES(MEM_BYTES)
  ) u_be (
      .i_clk               (ports.clk),
      .i_rst_n             (ports.rst_n),
      .i_uop               (ports.uop),
      .i_uop_valid         (ports.uop_valid),
      .o_uop_ready         (ports.uop_ready),
      .o_redirect_valid    (ports.redirect_valid),
      .o_redirect          (ports.redirect),
      .o_retire_valid      (retire_valid),
      .o_retire_ftq        (retire_ftq),
      .o_csr_valid         (ports.csr_valid),
      .o_csr               (ports.csr),
      .i_events            (ports.events),
      .i_refill_last       (ports.rvalid && ports.r.last),
      .i_refill_last_taken (ports.rvalid && ports.rready && ports.r.last),
      .i_refill_outstanding(refill_outstanding),
      .i_ftq_full          (u_dut.u_ftq.o_stall),
      .i_p2_pred           (u_dut.u_ftq.i_p2_pred[0]),
      .i_ras_top           (u_dut.u_ras_ind.o_ras_top),
      .i_meet_ok           (meet_ok),
      .i_p2                (u_dut.u_hist.o_p2),
      .i_correct           (u_dut.u_bp_sel.o_correct),
      .i_win_redirect      (u_dut.u_hist.o_redirect)
  );

  // Whole recovered history and stack, compared by the back end with the committed path
  lk_recover_mon u_recover (
      .i_clk        (ports.clk),
      .i_rst_n      (ports.rst_n),
      .i_redirect   (u_dut.u_hist.o_redirect),
      .i_p2_pred    (u_dut.u_ftq.i_p2_pred[0]),
      .i_wr_idx     (u_dut.u_ftq.o_wr_idx),
      .i_history    (u_dut.u_hist.u_ghist.history_view),
      .i_history_ptr(u_dut.u_hist.u_ghist.ptr_r),
      .i_phist      (u_dut.u_hist.u_ghist.held_r.snap.phist),
      .i_ipath      (u_dut.u_hist.u_ghist.held_r.snap.ipath),
      .i_stack      (u_dut.u_ras_ind.u_stack.stack_view),
      .i_stack_ptr  (u_dut.u_ras_ind.u_stack.spec_ptr_r)
  );

  initial u_be.recover = u_recover.check;

  lk_ifu_mon u_mon (
      .ports               (ports),
      .o_refill_outstanding(refill_outstanding),
      .o_tlb_outstanding   (tlb_outstanding)
  );

  lk_reset_traffic_mon u_reset_traffic (
      .ports         (ports),
      .i_retire_valid(retire_valid),
      .i_retire_ready(u_dut.u_hist.o_retire_ready),
      .i_fetch_ready (u_dut.u_icache.o_fetch_ready),
      .i_probe_ready (u_dut.u_icache.o_probe_ready),
      .i_pred_enable (u_dut.u_hist.o_pred_enable),
      .i_l0_enable   (u_dut.u_hist.o_l0_enable),
      .i_dual_enable (u_dut.u_hist.o_dual_enable)
  );

  // Meetings of the directed runs
  lk_meet_mon u_meet (
      .ports           (ports),
      .i_p2_pred       (u_dut.u_ftq.i_p2_pred),
      .i_wr_idx        (u_dut.u_ftq.o_wr_idx),
      .i_win_redirect  (u_dut.u_hist.o_redirect),
      .i_p2            (u_dut.u_hist.o_p2),
      .i_correct       (u_dut.u_bp_sel.o_correct),
      .i_sel_write     (u_dut.u_bp_sel.o_sel_write),
      .i_sel_upd       (u_dut.u_hist.o_sel_upd),
      .i_l0_write      (u_dut.u_btb.i_l0_write),
      .i_ftq_stall     (u_dut.u_ftq.o_stall),
      .i_align_redirect(u_dut.u_hist.i_align_redirect),
      .i_dec_redirect  (u_dut.u_hist.i_dec_redirect),
      .i_dropped_be    (dropped_be),
      .i_dropped_align (dropped_align),
      .i_probe         (u_dut.u_icache.i_probe),
      .i_probe_ready   (u_dut.u_icache.o_probe_ready),
      .o_met           (meet_ok)
  );

  // Parity flips into the cache arrays and the parity event checks
  bind lk_icache lk_icache_arrays u_tb_arrays ();

  lk_parity_inject u_parity (
      .ports    (ports),
      .i_p2_pred(u_dut.u_ftq.i_p2_pred)
  );

  // Mispredictions per branch, for the end-of-run report
  lk_branch_prof u_branch_prof (
      .i_clk           (ports.clk),
      .i_rst_n         (ports.rst_n),
      .i_measure       (u_be.rate_start_cycle >= 0),
      .i_uop           (ports.uop),
      .i_uop_valid     (ports.uop_valid),
      .i_uop_ready     (ports.uop_ready),
      .i_redirect_valid(ports.redirect_valid),
      .i_redirect      (ports.redirect),
      .i_p2_pred       (u_dut.u_ftq.i_p2_pred),
      .i_wr_idx        (u_dut.u_ftq.o_wr_idx),
      .i_retire        (u_dut.u_hist.i_retire),
      .i_retire_ready  (u_dut.u_hist.o_retire_ready)
  );

  `include "lk_tb_control.svh"

  // Predictor reference model, compared on every block written into the FTQ
  logic [GHIST_BUF-1:0] commit_ghist;
  always @(negedge ports.clk) if (u_be.snap != null) commit_ghist <= GHIST_BUF'(u_be.snap.ghist);

  lk_pred_monitor u_pred_mon (
      .i_clk              (ports.clk),
      .i_rst_n            (ports.rst_n),
      .i_p2_pred          (u_dut.u_ftq.i_p2_pred),
      .i_wr_idx           (u_dut.u_ftq.o_wr_idx),
      .i_p2               (u_dut.u_hist.o_p2),
      .i_p2_snap          (u_dut.u_hist.o_p2_snap),
      .i_pred_enable      (u_dut.u_hist.o_pred_enable),
      .i_l0_enable        (u_dut.u_hist.o_l0_enable),
      .i_dual_enable      (u_dut.u_hist.o_dual_enable),
      .i_ras_top          (u_dut.u_ras_ind.o_ras_top),
      .i_redirect         (u_dut.u_hist.o_redirect),
      .i_dir_upd          (u_dut.u_hist.o_dir_upd),
      .i_btb_upd          (u_dut.u_hist.o_btb_upd),
      .i_ind_upd          (u_dut.u_hist.o_ind_upd),
      .i_l0_write         (u_dut.u_btb.i_l0_write),
      .i_sel              (u_dut.u_bp_sel.o_sel),
      .i_correct          (u_dut.u_bp_sel.o_correct),
      .i_sel_write        (u_dut.u_bp_sel.o_sel_write),
      .i_sel_upd          (u_dut.u_hist.o_sel_upd),
      .i_commit_ghist     (commit_ghist),
      .i_ftq_stall        (u_dut.u_ftq.o_stall),
      .i_restart          (u_dut.u_hist.o_restart),
      .o_dropped_be       (dropped_be),
      .o_dropped_align    (dropped_align),
      .o_misselect        (model_misselect),
      .o_misselect_restart(model_misselect_restart),
      .o_misselect_history(model_misselect_history),
      .o_misselect_cause  (model_misselect_cause)
  );

  // Misselect rate and lost cycles for the rate runs
  lk_rate_mon u_rate_mon (
      .i_clk               (ports.clk),
      .i_rst_n             (ports.rst_n),
      .i_measure           (u_be.rate_start_cycle >= 0),
      .i_uop               (ports.uop),
      .i_uop_valid         (ports.uop_valid),
      .i_uop_ready         (ports.uop_ready),
      .i_redirect_valid    (ports.redirect_valid),
      .i_events            (ports.events),
      .i_refill_outstanding(refill_outstanding),
      .i_redirect          (u_dut.u_hist.o_redirect),
      .i_p2                (u_dut.u_hist.o_p2),
      .i_p2_pred           (u_dut.u_ftq.i_p2_pred),
      .i_wr_idx            (u_dut.u_ftq.o_wr_idx),
      .i_correct           (u_dut.u_bp_sel.o_correct),
      .i_ftq_stall         (u_dut.u_ftq.o_stall),
      .i_retire_ready      (u_dut.u_hist.o_retire_ready),
      .i_update_hold       (u_dut.u_hist.upd_hold),
      .i_ms_valid          (model_misselect),
      .i_ms_restart        (model_misselect_restart),
      .i_ms_history        (model_misselect_history),
      .i_ms_cause          (model_misselect_cause)
  );

  // Overrides by cause and restart cost for the rate runs
  lk_override_mon u_override_mon (
      .i_clk        (ports.clk),
      .i_rst_n      (ports.rst_n),
      .i_measure    (u_be.rate_start_cycle >= 0),
      .i_dual_enable(u_dut.u_hist.o_dual_enable),
      .i_p2         (u_dut.u_hist.o_p2),
      .i_p2_claim   (u_dut.u_hist.o_p2_claim),
      .i_correct    (u_dut.u_bp_sel.o_correct),
      .i_l0_write   (u_dut.u_btb.i_l0_write),
      .i_l0_flush   (u_dut.u_btb.i_walk.valid),
      .i_redirect   (u_dut.u_hist.o_redirect),
      .i_restart    (u_dut.u_hist.o_restart),
      .i_p2_pred    (u_dut.u_ftq.i_p2_pred),
      .i_sel        (u_dut.u_bp_sel.o_sel)
  );

  // What follows each fence.i in the rate runs
  lk_fence_mon u_fence_mon (
      .ports           (ports),
      .i_measure       (u_be.rate_start_cycle >= 0),
      .i_matched       (u_be.matched),
      .i_win_redirect  (u_dut.u_hist.o_redirect),
      .i_align_redirect(u_dut.u_hist.i_align_redirect),
      .i_p2_pred       (u_dut.u_ftq.i_p2_pred),
      .i_wr_idx        (u_dut.u_ftq.o_wr_idx)
  );

  final begin
    int unsigned pred_compared;
    int unsigned pred_mismatched;
    u_pred_mon.report(pred_compared, pred_mismatched);
    $display("tb_ifu: PRED %0d lookups compared with the reference model, %0d mismatched",
             pred_compared, pred_mismatched);
    if (pred_compared == 0) $error("tb_ifu: the predictor reference model compared no lookup");
    $display(
        "tb_ifu: AXI %0d refills, at most %0d outstanding; L2 TLB %0d walks, at most %0d outstanding",
        u_mon.refills, u_mon.max_refills, u_mon.walks, u_mon.max_walks);
  end

endmodule
