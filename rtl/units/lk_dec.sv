// Eight-wide RV64GC decode with compressed expansion and target check
//
// Eight lanes decode a bundle from the align buffer into the output register, which holds it
// until rename takes it whole. Each lane also checks the target of a direct branch or jal at a
// block exit and keeps the result in the output register. A mismatch ends the bundle at that
// lane at the output and raises a decode redirect from a register one cycle later. A fetch fault
// also cuts the bundle, and decode then waits for a back-end redirect.
module lk_dec
  import lk_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  redirect_t                     i_redirect,
    input  restart_t                      i_restart,
    input  logic                          i_sv39,
    input  inst_t         [DEC_WIDTH-1:0] i_inst,
    input  logic          [DEC_WIDTH-1:0] i_inst_valid,
    output logic                          o_inst_ready,
    output int_redirect_t                 o_redirect,
    output uop_t          [DEC_WIDTH-1:0] o_uop,
    output logic          [DEC_WIDTH-1:0] o_uop_valid,
    input  logic                          i_uop_ready
);

  // Reset register
  logic rst_n_r;
  logic open_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // The handshakes are closed by open_r, which is low in exactly the cycles in
  // which rst_n_r is low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else open_r <= 1'b1;
  end

  // Lanes
  uop_t [DEC_WIDTH-1:0] lane_uop;
  logic [DEC_WIDTH-1:0] lane_mismatch;

  for (genvar i = 0; i < DEC_WIDTH; i++) begin : g_lane
    lk_dec_lane u_lane (
        .i_inst    (i_inst[i]),
        .i_sv39    (i_sv39),
        .o_uop     (lane_uop[i]),
        .o_mismatch(lane_mismatch[i])
    );
  end

  // State
  uop_t          [DEC_WIDTH-1:0] uop_r;
  logic          [DEC_WIDTH-1:0] valid_r;
  logic          [DEC_WIDTH-1:0] mismatch_r;
  logic                          fault_r;
  logic                          fresh_r;
  int_redirect_t                 redirect_r;
  logic                          stop_r;
  logic                          bad_valid_r;
  restart_t                      bad_r;

  logic                          flush;
  logic                          room;
  logic                          bad_pending;
  restart_t                      bad_next;
  logic                          load_bad;
  logic                          take;

  assign flush = i_redirect.valid && i_redirect.src == SRC_BE;

  // Only the source of a redirect matters here, and only the fault fields of a restart
  logic unused_inputs;
  assign unused_inputs = ^{i_redirect, i_restart.pc, bad_r.valid, bad_r.pc, bad_r.bad};

  // Output register empty or moving
  assign room = !(|valid_r) || i_uop_ready;
  assign o_inst_ready = open_r && room;

  // Bad restart: one faulting micro-op once older ones have left
  assign bad_pending = (i_restart.valid && i_restart.bad) || (bad_valid_r && !flush);
  assign bad_next = (i_restart.valid && i_restart.bad) ? i_restart : bad_r;
  assign load_bad = bad_pending && (room || flush);

  // Output bundle: lanes up to the first mismatch. A fetch fault is always the last valid lane.
  logic [DEC_WIDTH-1:0] shown;
  logic [DEC_WIDTH-1:0] first;
  logic                 found;
  logic                 fault_shown;
  logic                 hold;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < DEC_WIDTH; i++) begin
      shown[i] = valid_r[i] && !seen;
      first[i] = shown[i] && mismatch_r[i];
      seen = seen || first[i];
    end
    found = |first;
    fault_shown = fault_r && !found;
  end

  // A fresh bundle that ends in a mismatch or a fault makes every input instruction younger
  // than its cut, and so does our own redirect shown this cycle
  assign hold = fresh_r && (found || fault_shown);
  assign take = room && (|i_inst_valid) && !flush && !redirect_r.valid && !hold && !stop_r &&
      !bad_pending;

  // Only fetch faults cut the bundle on its way in, because the mismatch is applied at the output
  logic [DEC_WIDTH-1:0] keep;
  logic                 fault_kept;

  always_comb begin
    logic cut;
    cut = 1'b0;
    for (int i = 0; i < DEC_WIDTH; i++) begin
      keep[i] = i_inst_valid[i] && !cut;
      cut = cut || (keep[i] && i_inst[i].exc.valid);
    end
    fault_kept = cut;
  end

  // Redirect from the registered lanes, one cycle after the bundle is shown
  pc_t                 branch_pc;
  pc_t                 branch_offset;
  uop_class_e          branch_cls;
  logic          [4:0] branch_rd;
  int_redirect_t       redirect_next;

  always_comb begin
    redirect_next = '0;
    branch_pc     = '0;
    branch_offset = '0;
    branch_cls    = uop_class_e'('0);
    branch_rd     = '0;
    for (int i = 0; i < DEC_WIDTH; i++) begin
      if (first[i]) begin
        redirect_next.ftq  = uop_r[i].ftq;
        redirect_next.slot = uop_r[i].slot;
        branch_pc          = uop_r[i].pc[PC_W-1:0];
        branch_offset      = uop_r[i].imm[PC_W-1:0];
        branch_cls         = uop_r[i].cls;
        branch_rd          = uop_r[i].rd;
      end
    end

    redirect_next.valid = fresh_r && found && !flush;
    redirect_next.taken = 1'b1;
    redirect_next.ras_op = (branch_cls == UOP_JAL && (branch_rd == 5'd1 || branch_rd == 5'd5)) ?
        RAS_PUSH : RAS_NONE;
    redirect_next.target = branch_pc + branch_offset;
  end

  // Faulting micro-op of a bad restart
  uop_t bad_uop;

  always_comb begin
    bad_uop     = '0;
    bad_uop.pc  = bad_next.bad_pc;
    bad_uop.ftq = bad_next.ftq;
    bad_uop.cls = UOP_ILLEGAL;
    bad_uop.exc = '{valid: 1'b1, cause: bad_next.bad_cause, upper: 1'b0};
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      valid_r    <= '0;
      mismatch_r <= '0;
      fault_r    <= 1'b0;
      fresh_r    <= 1'b0;
    end else begin
      fresh_r <= take;
      if (load_bad) begin
        valid_r    <= DEC_WIDTH'(1);
        mismatch_r <= '0;
        fault_r    <= 1'b0;
      end else if (flush) begin
        valid_r    <= '0;
        mismatch_r <= '0;
        fault_r    <= 1'b0;
      end else if (take) begin
        valid_r    <= keep;
        mismatch_r <= lane_mismatch & keep;
        fault_r    <= fault_kept;
      end else if (i_uop_ready) begin
        valid_r    <= '0;
        mismatch_r <= '0;
        fault_r    <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_bad) begin
      uop_r[0] <= bad_uop;
    end else if (take) begin
      uop_r <= lane_uop;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      redirect_r  <= '0;
      stop_r      <= 1'b0;
      bad_valid_r <= 1'b0;
      bad_r       <= '0;
    end else begin
      redirect_r  <= redirect_next;
      bad_valid_r <= bad_pending && !load_bad;
      bad_r       <= bad_next;
      if (load_bad || (fresh_r && fault_shown && !flush)) begin
        stop_r <= 1'b1;
      end else if (flush) begin
        stop_r <= 1'b0;
      end
    end
  end

  assign o_uop       = uop_r;
  assign o_uop_valid = shown & {DEC_WIDTH{open_r}};
  assign o_redirect  = redirect_r;

`ifndef SYNTHESIS
  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  // Valid lanes are contiguous from lane 0
  assert property (@(posedge i_clk) disable iff (checks_off) ((valid_r & (valid_r + 1'b1)) == '0))
  else $error("micro-op lanes not contiguous: %b", valid_r);

  assert property (@(posedge i_clk) disable iff (checks_off)
                   ((i_inst_valid & (i_inst_valid + 1'b1)) == '0))
  else $error("instruction lanes from align not contiguous: %b", i_inst_valid);

  // A bundle holds still until rename takes it or the back end flushes it
  assert property (@(posedge i_clk) disable iff (checks_off)
                   (|o_uop_valid) && !i_uop_ready && !flush |=>
                   $stable(
      o_uop_valid
  ) && $stable(
      o_uop
  ))
  else $error("micro-op bundle changed while stalled");

  // A decode redirect comes back in the cycle it is raised
  assert property (@(posedge i_clk) disable iff (checks_off)
                   i_redirect.valid && i_redirect.src == SRC_DEC |-> redirect_r.valid)
  else $error("decode redirect arrived that decode did not raise");

  assert property (@(posedge i_clk) disable iff (checks_off) redirect_r.valid |-> !$past(
      redirect_r.valid
  ))
  else $error("decode redirect held for two cycles");

  // A shown mismatch is redirected unless the back end flushes first
  assert property (@(posedge i_clk) disable iff (checks_off) fresh_r && found && !flush |=>
                   redirect_r.valid)
  else $error("mismatch shown without a decode redirect");

  // Nothing is taken while a cut bundle waits for its redirect
  assert property (@(posedge i_clk) disable iff (checks_off) hold |-> !take)
  else $error("bundle taken behind a cut");
`endif

endmodule
