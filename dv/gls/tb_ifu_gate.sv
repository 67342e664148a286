// Top-level testbench of the synthesized lk_ifu netlist, with no RTL of the design beside it

module tb_ifu_gate;
  import lk_pkg::*;

  localparam longint unsigned MEM_BASE = 64'h8000_0000;
  localparam int MEM_BYTES = 32'h0040_0000;

  lk_ifu_ports ports ();

  logic     [XLEN-1:0] boot_pc;
  logic                retire_valid;
  ftq_idx_t            retire_ftq;
  logic                refill_outstanding;
  logic                tlb_outstanding;
  logic                meet_ok;
  logic                dropped_be;
  logic                dropped_align;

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

  // Unit ports of the netlist under the RTL's types. Synthesis writes each port as a flat vector,
  // so a width that differs from the type fails the run rather than being cut or padded.
  `define LK_GATE_PORT(name, path) \
  assign name = path; \
  initial \
    if ($bits(path) != $bits(name)) \
      $fatal(1, "tb_ifu_gate: %s has %0d bits in the netlist, %0d here", `"path`", $bits(path), \
             $bits(name));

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
  restart_t            restart;
  int_redirect_t       align_redirect;
  int_redirect_t       dec_redirect;
  l0_write_t           l0_write;
  sel_entry_t    [1:0] sel;
  p2_correct_t         correct;
  sel_write_t          sel_write;
  probe_t              probe;
  logic                probe_ready;

  `LK_GATE_PORT(p2_pred, u_dut.u_ftq.i_p2_pred)
  `LK_GATE_PORT(wr_idx, u_dut.u_ftq.o_wr_idx)
  `LK_GATE_PORT(ftq_stall, u_dut.u_ftq.o_stall)
  `LK_GATE_PORT(ras_top, u_dut.u_ras_ind.o_ras_top)
  `LK_GATE_PORT(win_redirect, u_dut.u_hist.o_redirect)
  `LK_GATE_PORT(p2, u_dut.u_hist.o_p2)
  `LK_GATE_PORT(p2_snap, u_dut.u_hist.o_p2_snap)
  `LK_GATE_PORT(pred_enable, u_dut.u_hist.o_pred_enable)
  `LK_GATE_PORT(l0_enable, u_dut.u_hist.o_l0_enable)
  `LK_GATE_PORT(dual_enable, u_dut.u_hist.o_dual_enable)
  `LK_GATE_PORT(dir_upd, u_dut.u_hist.o_dir_upd)
  `LK_GATE_PORT(btb_upd, u_dut.u_hist.o_btb_upd)
  `LK_GATE_PORT(ind_upd, u_dut.u_hist.o_ind_upd)
  `LK_GATE_PORT(sel_upd, u_dut.u_hist.o_sel_upd)
  `LK_GATE_PORT(restart, u_dut.u_hist.o_restart)
  `LK_GATE_PORT(align_redirect, u_dut.u_hist.i_align_redirect)
  `LK_GATE_PORT(dec_redirect, u_dut.u_hist.i_dec_redirect)
  `LK_GATE_PORT(l0_write, u_dut.u_btb.i_l0_write)
  `LK_GATE_PORT(sel, u_dut.u_bp_sel.o_sel)
  `LK_GATE_PORT(correct, u_dut.u_bp_sel.o_correct)
  `LK_GATE_PORT(sel_write, u_dut.u_bp_sel.o_sel_write)
  `LK_GATE_PORT(probe, u_dut.u_icache.i_probe)
  `LK_GATE_PORT(probe_ready, u_dut.u_icache.o_probe_ready)

  `undef LK_GATE_PORT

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
      .i_probe         (probe),
      .i_probe_ready   (probe_ready),
      .o_met           (meet_ok)
  );

  // Predictor reference model, compared on every block written into the FTQ
  logic [GHIST_BUF-1:0] commit_ghist;
  always @(negedge ports.clk) if (u_be.snap != null) commit_ghist <= GHIST_BUF'(u_be.snap.ghist);

  lk_pred_monitor u_pred_mon (
      .i_clk          (ports.clk),
      .i_rst_n        (ports.rst_n),
      .i_p2_pred      (p2_pred),
      .i_wr_idx       (wr_idx),
      .i_p2           (p2),
      .i_p2_snap      (p2_snap),
      .i_pred_enable  (pred_enable),
      .i_l0_enable    (l0_enable),
      .i_dual_enable  (dual_enable),
      .i_ras_top      (ras_top),
      .i_redirect     (win_redirect),
      .i_dir_upd      (dir_upd),
      .i_btb_upd      (btb_upd),
      .i_ind_upd      (ind_upd),
      .i_l0_write     (l0_write),
      .i_sel          (sel),
      .i_correct      (correct),
      .i_sel_write    (sel_write),
      .i_sel_upd      (sel_upd),
      .i_commit_ghist (commit_ghist),
      .i_ftq_stall    (ftq_stall),
      .i_restart      (restart),
      .o_dropped_be   (dropped_be),
      .o_dropped_align(dropped_align)
  );

  // Unknown values at the start, at the end of each reset and out of reset
  lk_gate_x_mon u_x_mon (.ports(ports));

  lk_gate_start u_start ();

  `include "lk_tb_control.svh"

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
