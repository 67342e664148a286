// Gate-level stand-in for lk_ifu: the synthesized netlist drives the ports, and the RTL runs
// beside it in lock step. The testbench's predictor checks read signals inside lk_ifu that the
// flat netlist no longer has, so those come from the RTL through the probes below, and every
// output of the netlist is compared with the RTL's while out of reset.

module lk_ifu_gls
  import lk_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [XLEN-1:0] i_boot_pc,

    input logic         i_redirect_valid,
    input be_redirect_t i_redirect,

    input logic     i_retire_valid,
    input ftq_idx_t i_retire_ftq,

    input logic       i_csr_valid,
    input csr_write_t i_csr,

    output uop_t [DEC_WIDTH-1:0] o_uop,
    output logic [DEC_WIDTH-1:0] o_uop_valid,
    input  logic                 i_uop_ready,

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

    output logic        o_l2tlb_req_valid,
    input  logic        i_l2tlb_req_ready,
    output l2tlb_req_t  o_l2tlb_req,
    input  logic        i_l2tlb_resp_valid,
    input  l2tlb_resp_t i_l2tlb_resp,

    output events_t o_events
);

  // RTL outputs
  uop_t       [ DEC_WIDTH-1:0] rtl_uop;
  logic       [ DEC_WIDTH-1:0] rtl_uop_valid;
  logic                        rtl_arvalid;
  logic       [  AXI_ID_W-1:0] rtl_arid;
  logic       [AXI_ADDR_W-1:0] rtl_araddr;
  logic       [           7:0] rtl_arlen;
  logic       [           2:0] rtl_arsize;
  logic       [           1:0] rtl_arburst;
  logic                        rtl_rready;
  logic                        rtl_l2tlb_req_valid;
  l2tlb_req_t                  rtl_l2tlb_req;
  events_t                     rtl_events;

  // Netlist, bound by the simulation configuration
  lk_ifu u_gate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_boot_pc         (i_boot_pc),
      .i_redirect_valid  (i_redirect_valid),
      .i_redirect        (i_redirect),
      .i_retire_valid    (i_retire_valid),
      .i_retire_ftq      (i_retire_ftq),
      .i_csr_valid       (i_csr_valid),
      .i_csr             (i_csr),
      .o_uop             (o_uop),
      .o_uop_valid       (o_uop_valid),
      .i_uop_ready       (i_uop_ready),
      .o_axi_arvalid     (o_axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .o_axi_arid        (o_axi_arid),
      .o_axi_araddr      (o_axi_araddr),
      .o_axi_arlen       (o_axi_arlen),
      .o_axi_arsize      (o_axi_arsize),
      .o_axi_arburst     (o_axi_arburst),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (o_axi_rready),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .o_l2tlb_req_valid (o_l2tlb_req_valid),
      .i_l2tlb_req_ready (i_l2tlb_req_ready),
      .o_l2tlb_req       (o_l2tlb_req),
      .i_l2tlb_resp_valid(i_l2tlb_resp_valid),
      .i_l2tlb_resp      (i_l2tlb_resp),
      .o_events          (o_events)
  );

  // RTL in lock step
  lk_ifu u_rtl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_boot_pc         (i_boot_pc),
      .i_redirect_valid  (i_redirect_valid),
      .i_redirect        (i_redirect),
      .i_retire_valid    (i_retire_valid),
      .i_retire_ftq      (i_retire_ftq),
      .i_csr_valid       (i_csr_valid),
      .i_csr             (i_csr),
      .o_uop             (rtl_uop),
      .o_uop_valid       (rtl_uop_valid),
      .i_uop_ready       (i_uop_ready),
      .o_axi_arvalid     (rtl_arvalid),
      .i_axi_arready     (i_axi_arready),
      .o_axi_arid        (rtl_arid),
      .o_axi_araddr      (rtl_araddr),
      .o_axi_arlen       (rtl_arlen),
      .o_axi_arsize      (rtl_arsize),
      .o_axi_arburst     (rtl_arburst),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (rtl_rready),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .o_l2tlb_req_valid (rtl_l2tlb_req_valid),
      .i_l2tlb_req_ready (i_l2tlb_req_ready),
      .o_l2tlb_req       (rtl_l2tlb_req),
      .i_l2tlb_resp_valid(i_l2tlb_resp_valid),
      .i_l2tlb_resp      (i_l2tlb_resp),
      .o_events          (rtl_events)
  );

  // Probes under the instance names the testbench uses, each with the signals of its unit
  lk_gls_probe u_ftq (
      .i_p2_pred(u_rtl.u_ftq.i_p2_pred),
      .o_wr_idx (u_rtl.u_ftq.o_wr_idx),
      .o_stall  (u_rtl.u_ftq.o_stall)
  );

  lk_gls_probe u_ras_ind (.o_ras_top(u_rtl.u_ras_ind.o_ras_top));

  lk_gls_probe u_hist (
      .o_p2            (u_rtl.u_hist.o_p2),
      .o_p2_snap       (u_rtl.u_hist.o_p2_snap),
      .o_pred_enable   (u_rtl.u_hist.o_pred_enable),
      .o_l0_enable     (u_rtl.u_hist.o_l0_enable),
      .o_dual_enable   (u_rtl.u_hist.o_dual_enable),
      .o_retire_ready  (u_rtl.u_hist.o_retire_ready),
      .i_align_redirect(u_rtl.u_hist.i_align_redirect),
      .i_dec_redirect  (u_rtl.u_hist.i_dec_redirect),
      .o_redirect      (u_rtl.u_hist.o_redirect),
      .o_dir_upd       (u_rtl.u_hist.o_dir_upd),
      .o_btb_upd       (u_rtl.u_hist.o_btb_upd),
      .o_ind_upd       (u_rtl.u_hist.o_ind_upd),
      .o_sel_upd       (u_rtl.u_hist.o_sel_upd)
  );

  lk_gls_probe u_btb (.i_l0_write(u_rtl.u_btb.i_l0_write));

  lk_gls_probe u_bp_sel (
      .o_sel      (u_rtl.u_bp_sel.o_sel),
      .o_correct  (u_rtl.u_bp_sel.o_correct),
      .o_sel_write(u_rtl.u_bp_sel.o_sel_write)
  );

  // The cache arrays the testbench reads and flips are those of the RTL beside the netlist
  lk_gls_icache u_icache ();

  // Control outputs: valids, readies and event pulses
  localparam int CONTROL_W = DEC_WIDTH + 3 + $bits(events_t);

  logic [CONTROL_W-1:0] gate_control;
  logic [CONTROL_W-1:0] rtl_control;

  assign gate_control = {o_uop_valid, o_axi_arvalid, o_axi_rready, o_l2tlb_req_valid, o_events};
  assign rtl_control  = {rtl_uop_valid, rtl_arvalid, rtl_rready, rtl_l2tlb_req_valid, rtl_events};

  // Cycle counts for the summary
  longint unsigned cycles_checked = 0;
  longint unsigned cycles_unknown = 0;
  longint unsigned cycles_differ = 0;
  longint unsigned uops_compared = 0;
  longint          first_unknown = -1;
  longint          first_differ = -1;
  longint unsigned cycle = 0;

  function automatic bit outputs_differ();
    bit differ;
    differ = gate_control !== rtl_control;
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      if (rtl_uop_valid[lane] === 1'b1 && o_uop[lane] !== rtl_uop[lane]) differ = 1;
    end
    if (rtl_arvalid === 1'b1 &&
        {o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst} !==
        {rtl_arid, rtl_araddr, rtl_arlen, rtl_arsize, rtl_arburst})
      differ = 1;
    if (rtl_l2tlb_req_valid === 1'b1 && o_l2tlb_req !== rtl_l2tlb_req) differ = 1;
    return differ;
  endfunction

  // Half a cycle in, before any clock edge, the netlist must still show X on its control outputs,
  // or the run did not start from X and the checks below prove nothing about reset.
  int unsigned unknown_at_start = 0;

  initial begin
    #0.5;
    for (int bit_index = 0; bit_index < CONTROL_W; bit_index++)
    if ($isunknown(gate_control[bit_index])) unknown_at_start++;
  end

  // Checked at the falling edge, when the zero-delay netlist has settled. A cycle counts as out
  // of reset from the one in which the reset input is first seen high.
  always @(negedge i_clk) begin
    cycle++;
    if (i_rst_n === 1'b1) begin
      cycles_checked++;
      uops_compared += $countones(rtl_uop_valid & {DEC_WIDTH{i_uop_ready}});
      if ($isunknown(gate_control)) begin
        cycles_unknown++;
        if (first_unknown < 0) begin
          first_unknown = longint'(cycle);
          $error(
              "lk_ifu_gls: netlist control output unknown in cycle %0d: uop_valid %b arvalid %b rready %b l2tlb_req_valid %b events %b",
              cycle, o_uop_valid, o_axi_arvalid, o_axi_rready, o_l2tlb_req_valid, o_events);
        end
      end
      if (outputs_differ()) begin
        cycles_differ++;
        if (first_differ < 0) begin
          first_differ = longint'(cycle);
          $error("lk_ifu_gls: netlist outputs differ from the RTL in cycle %0d: control %b, RTL %b",
                 cycle, gate_control, rtl_control);
        end
      end
    end
  end

  final begin
    $display(
        "tb_ifu: GLS %0d cycles out of reset, %0d with an unknown control output, %0d differing from the RTL, %0d micro-ops compared",
        cycles_checked, cycles_unknown, cycles_differ, uops_compared);
    $display("tb_ifu: GLS %0d of %0d control output bits unknown before the first clock edge",
             unknown_at_start, CONTROL_W);
    if (cycles_checked == 0 || uops_compared == 0)
      $error("lk_ifu_gls: nothing was compared out of reset");
    if (unknown_at_start == 0) $error("lk_ifu_gls: the netlist did not start from unknown values");
  end

endmodule
