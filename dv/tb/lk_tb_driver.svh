// Shared body of tb_ifu and tb_ifu_gate, included inside each module

  localparam longint unsigned MEM_BASE = 64'h8000_0000;
  localparam int MEM_BYTES = 32'h0040_0000;

  // Top-level ports, shared with the monitors
  lk_ifu_ports ports ();

  logic                            [XLEN-1:0] boot_pc;
  logic                                       retire_valid;
  ftq_idx_t                                   retire_ftq;
  logic                                       refill_outstanding;
  logic                                       tlb_outstanding;
  logic                                       meet_ok;
  logic                                       dropped_be;
  logic                                       dropped_align;
  logic                                       model_misselect;
  logic                                       model_misselect_restart;
  logic                                       model_misselect_history;
  lk_pred_model::misselect_cause_e            model_misselect_cause;
  int unsigned                                model_zero_sel_fills;
  int unsigned                                model_ind_over_cond;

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

  // Unit ports read by the checkers, under the RTL's types. The netlist has each port as a flat
  // vector, so we stop at time zero on a width that differs rather than cut or pad it.
  `define LK_TB_TAP(name, path) \
  assign name = path; \
  initial \
    if ($bits(path) != $bits(name)) \
      $fatal(1, "%m: %s has %0d bits in the DUT, %0d here", `"path`", $bits(path), $bits(name));

  pred_block_t   [1:0] p2_pred;
  ftq_idx_t            wr_idx;
  logic                ftq_stall;
  ras_top_t            ras_top;
  redirect_t           win_redirect;
  p0_lookup_t          p2;
  hist_snap_t    [1:0] p2_snap;
  logic                pred_enable;
  logic                l0_enable;
  logic                dual_enable;
  dir_update_t         dir_upd;
  btb_update_t         btb_upd;
  ind_update_t         ind_upd;
  sel_write_t          sel_upd;
  retire_block_t [1:0] retire;
  logic                retire_ready;
  restart_t            restart;
  int_redirect_t       align_redirect;
  int_redirect_t       dec_redirect;
  l0_write_t           l0_write;
  sel_entry_t    [1:0] sel;
  p2_correct_t         correct;
  sel_write_t          sel_write;
  probe_t              probe;
  logic                probe_ready;

  `LK_TB_TAP(p2_pred, u_dut.u_ftq.i_p2_pred)
  `LK_TB_TAP(wr_idx, u_dut.u_ftq.o_wr_idx)
  `LK_TB_TAP(ftq_stall, u_dut.u_ftq.o_stall)
  `LK_TB_TAP(ras_top, u_dut.u_ras_ind.o_ras_top)
  `LK_TB_TAP(win_redirect, u_dut.u_hist.o_redirect)
  `LK_TB_TAP(p2, u_dut.u_hist.o_p2)
  `LK_TB_TAP(p2_snap, u_dut.u_hist.o_p2_snap)
  `LK_TB_TAP(pred_enable, u_dut.u_hist.o_pred_enable)
  `LK_TB_TAP(l0_enable, u_dut.u_hist.o_l0_enable)
  `LK_TB_TAP(dual_enable, u_dut.u_hist.o_dual_enable)
  `LK_TB_TAP(dir_upd, u_dut.u_hist.o_dir_upd)
  `LK_TB_TAP(btb_upd, u_dut.u_hist.o_btb_upd)
  `LK_TB_TAP(ind_upd, u_dut.u_hist.o_ind_upd)
  `LK_TB_TAP(sel_upd, u_dut.u_hist.o_sel_upd)
  `LK_TB_TAP(retire, u_dut.u_hist.i_retire)
  `LK_TB_TAP(retire_ready, u_dut.u_hist.o_retire_ready)
  `LK_TB_TAP(restart, u_dut.u_hist.o_restart)
  `LK_TB_TAP(align_redirect, u_dut.u_hist.i_align_redirect)
  `LK_TB_TAP(dec_redirect, u_dut.u_hist.i_dec_redirect)
  `LK_TB_TAP(l0_write, u_dut.u_btb.i_l0_write)
  `LK_TB_TAP(sel, u_dut.u_bp_sel.o_sel)
  `LK_TB_TAP(correct, u_dut.u_bp_sel.o_correct)
  `LK_TB_TAP(sel_write, u_dut.u_bp_sel.o_sel_write)
  `LK_TB_TAP(probe, u_dut.u_icache.i_probe)
  `LK_TB_TAP(probe_ready, u_dut.u_icache.o_probe_ready)

  `undef LK_TB_TAP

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
      .i_ftq_full          (ftq_stall),
      .i_p2_pred           (p2_pred[0]),
      .i_ras_top           (ras_top),
      .i_meet_ok           (meet_ok),
      .i_p2                (p2),
      .i_correct           (correct),
      .i_win_redirect      (win_redirect)
  );

  lk_ifu_mon u_mon (
      .ports               (ports),
      .o_refill_outstanding(refill_outstanding),
      .o_tlb_outstanding   (tlb_outstanding)
  );

  // Meetings of the directed runs
  lk_meet_mon u_meet (
      .ports           (ports),
      .i_p2_pred       (p2_pred),
      .i_wr_idx        (wr_idx),
      .i_win_redirect  (win_redirect),
      .i_p2            (p2),
      .i_correct       (correct),
      .i_sel_write     (sel_write),
      .i_sel_upd       (sel_upd),
      .i_l0_write      (l0_write),
      .i_ftq_stall     (ftq_stall),
      .i_align_redirect(align_redirect),
      .i_dec_redirect  (dec_redirect),
      .i_dropped_be    (dropped_be),
      .i_dropped_align (dropped_align),
      .i_zero_sel_fills(model_zero_sel_fills),
      .i_ind_over_cond (model_ind_over_cond),
      .i_probe         (probe),
      .i_probe_ready   (probe_ready),
      .o_met           (meet_ok)
  );

  localparam int RESET_CYCLES = 8;
  localparam int RESET_WAIT_MAX = 400;
  localparam int RESET_WALK_WAIT_MAX = 40000;

  // Reset, then an optional second reset in mid-traffic, with the images loaded again because
  // the golden path starts over
  int reset_at;
  int reset_len;
  bit require_reset_outstanding;
  bit reset_on_walk;
  bit reset_on_ar;
  bit reset_met_refill;
  bit reset_met_walk;
  logic [VPN_W-1:0] fault_vpn;

  initial begin
    boot_pc   = BOOT_PC_DEFAULT;
    reset_at  = 0;
    reset_len = 4;
    void'($value$plusargs("BOOT_PC=%h", boot_pc));
    void'($value$plusargs("RESET_AT=%d", reset_at));
    void'($value$plusargs("RESET_LEN=%d", reset_len));
    require_reset_outstanding = $test$plusargs("REQUIRE_RESET_OUTSTANDING");
    reset_on_walk = $test$plusargs("RESET_ON_WALK");
    reset_on_ar = $test$plusargs("RESET_ON_AR");
    reset_met_refill = 0;
    reset_met_walk = 0;

    ports.rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge ports.clk);
    ports.rst_n <= 1'b1;

    if (reset_at > 0) begin
      repeat (reset_at) @(posedge ports.clk);
      // Wait for a refill or walk in flight, so the reset cuts into traffic. +RESET_ON_WALK
      // waits for an L2 TLB walk alone, and longer, because walks are rare.
      for (
          int i = 0;
          i < (reset_on_walk ? RESET_WALK_WAIT_MAX : RESET_WAIT_MAX) &&
          !(tlb_outstanding || (refill_outstanding && !reset_on_walk));
          i++
      )
      @(posedge ports.clk);
      // +RESET_ON_AR then waits for an AR held by arready low, judged between edges, so that
      // the reset starts right after a cycle in which arvalid is waiting
      if (reset_on_ar) begin
        for (int i = 0; i < (reset_on_walk ? RESET_WALK_WAIT_MAX : RESET_WAIT_MAX); i++) begin
          @(negedge ports.clk);
          if (ports.arvalid && !ports.arready &&
              (tlb_outstanding || (refill_outstanding && !reset_on_walk)))
            break;
        end
        @(posedge ports.clk);
      end
      reset_met_refill = refill_outstanding;
      reset_met_walk   = tlb_outstanding;
      $display(
          "tb_ifu: reset in mid-traffic at %0t, refill outstanding %0d, L2 TLB walk outstanding %0d",
          $time, reset_met_refill, reset_met_walk);
      if (require_reset_outstanding && !(reset_met_walk || (reset_met_refill && !reset_on_walk)))
      begin
        $display("tb_ifu: FAIL no %s outstanding at the mid-traffic reset",
                 reset_on_walk ? "L2 TLB walk" : "refill or walk");
        $fatal(1, "nothing outstanding at the mid-traffic reset");
      end
      ports.rst_n <= 1'b0;
      @(negedge ports.clk);
      u_be.load_image();
      u_mem.load(u_be.image_path);
      install_handler();
      repeat (reset_len) @(posedge ports.clk);
      ports.rst_n <= 1'b1;
    end
  end

  task automatic install_handler();
    if (u_be.handler_installed) begin
      foreach (u_be.DEFAULT_HANDLER_WORDS[i]) begin
        for (int b = 0; b < 4; b++)
        u_mem.write_byte(u_be.handler_addr + 64'(4 * i + b), u_be.DEFAULT_HANDLER_WORDS[i][8*b+:8]);
      end
    end
  endtask

  // Handler words, code patches and satp writes reach the memory and L2 TLB models between edges
  initial begin
    @(negedge ports.clk);
    install_handler();
    if ($value$plusargs("TLB_FAULT_VPN=%h", fault_vpn)) u_l2tlb.inject_fault(fault_vpn);
  end

  // sfence.vma and satp writes as the ports carry them, for the L2 TLB page rule
  always @(negedge ports.clk) begin
    if (ports.rst_n && ports.redirect_valid && ports.redirect.kind == RD_SFENCE)
      u_l2tlb.note_sfence(ports.redirect.sfence);
    if (ports.rst_n && ports.csr_valid && ports.csr.addr == CSR_SATP) u_l2tlb.note_satp();
  end

  always @(negedge ports.clk) begin
    while (u_be.patch_out.size() != 0) u_mem.apply_patch(u_be.patch_out.pop_front());
    while (u_be.satp_out.size() != 0) u_l2tlb.set_satp(u_be.satp_out.pop_front());
  end

  // Predictor reference model, compared on every block written into the FTQ
  logic [GHIST_BUF-1:0] commit_ghist;
  always @(negedge ports.clk) if (u_be.snap != null) commit_ghist <= GHIST_BUF'(u_be.snap.ghist);

  lk_pred_monitor u_pred_mon (
      .i_clk              (ports.clk),
      .i_rst_n            (ports.rst_n),
      .i_p2_pred          (p2_pred),
      .i_wr_idx           (wr_idx),
      .i_p2               (p2),
      .i_p2_snap          (p2_snap),
      .i_pred_enable      (pred_enable),
      .i_l0_enable        (l0_enable),
      .i_dual_enable      (dual_enable),
      .i_ras_top          (ras_top),
      .i_redirect         (win_redirect),
      .i_dir_upd          (dir_upd),
      .i_btb_upd          (btb_upd),
      .i_ind_upd          (ind_upd),
      .i_l0_write         (l0_write),
      .i_sel              (sel),
      .i_correct          (correct),
      .i_sel_write        (sel_write),
      .i_sel_upd          (sel_upd),
      .i_retire           (retire),
      .i_retire_ready     (retire_ready),
      .i_commit_ghist     (commit_ghist),
      .i_ftq_stall        (ftq_stall),
      .i_restart          (restart),
      .o_dropped_be       (dropped_be),
      .o_dropped_align    (dropped_align),
      .o_misselect        (model_misselect),
      .o_misselect_restart(model_misselect_restart),
      .o_misselect_history(model_misselect_history),
      .o_misselect_cause  (model_misselect_cause),
      .o_zero_sel_fills   (model_zero_sel_fills),
      .o_ind_over_cond    (model_ind_over_cond)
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
