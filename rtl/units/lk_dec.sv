// Eight-wide RV64GC decode with compressed expansion and target check
//
// Eight lanes decode a bundle from the align buffer into the output register, which holds it
// until rename takes it whole. A direct branch or jal at a block exit whose computed target
// differs from the prediction cuts the bundle after it and raises a decode redirect from a
// register in the next cycle. A fetch fault also cuts the bundle, and decode then waits for a
// back-end redirect.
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

  // Lanes
  uop_t    [DEC_WIDTH-1:0] lane_uop;
  logic    [DEC_WIDTH-1:0] lane_mismatch;
  pc_t     [DEC_WIDTH-1:0] lane_target;
  ras_op_e [DEC_WIDTH-1:0] lane_ras_op;

  for (genvar i = 0; i < DEC_WIDTH; i++) begin : g_lane
    lk_dec_lane u_lane (
        .i_inst    (i_inst[i]),
        .i_sv39    (i_sv39),
        .o_uop     (lane_uop[i]),
        .o_mismatch(lane_mismatch[i]),
        .o_target  (lane_target[i]),
        .o_ras_op  (lane_ras_op[i])
    );
  end

  // State
  uop_t          [DEC_WIDTH-1:0] uop_r;
  logic          [DEC_WIDTH-1:0] valid_r;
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
  assign o_inst_ready = i_rst_n && room;

  // Bad restart: one faulting micro-op once older ones have left
  assign bad_pending = (i_restart.valid && i_restart.bad) || (bad_valid_r && !flush);
  assign bad_next = (i_restart.valid && i_restart.bad) ? i_restart : bad_r;
  assign load_bad = bad_pending && (room || flush);

  // Our own redirect, shown this cycle, makes every input instruction younger than the cut
  assign take = room && (|i_inst_valid) && !flush && !redirect_r.valid && !stop_r && !bad_pending;

  // Cut after the oldest mismatch or fetch fault
  logic          [DEC_WIDTH-1:0] keep;
  logic                          cut;
  logic                          fault_kept;
  logic                          found;
  int_redirect_t                 redirect_next;

  always_comb begin
    cut           = 1'b0;
    fault_kept    = 1'b0;
    found         = 1'b0;
    redirect_next = '0;
    for (int i = 0; i < DEC_WIDTH; i++) begin
      keep[i] = i_inst_valid[i] && !cut;
      if (keep[i] && i_inst[i].exc.valid) begin
        fault_kept = 1'b1;
      end
      if (keep[i] && lane_mismatch[i] && !found) begin
        found                = 1'b1;
        redirect_next.ftq    = i_inst[i].ftq;
        redirect_next.slot   = i_inst[i].slot;
        redirect_next.ras_op = lane_ras_op[i];
        redirect_next.target = lane_target[i];
      end
      cut = cut || (keep[i] && (lane_mismatch[i] || i_inst[i].exc.valid));
    end
    redirect_next.valid       = take && found;
    redirect_next.taken       = 1'b1;
    redirect_next.refetch     = 1'b0;
    redirect_next.clear_slots = '0;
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
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (load_bad) begin
      valid_r <= DEC_WIDTH'(1);
    end else if (flush) begin
      valid_r <= '0;
    end else if (take) begin
      valid_r <= keep;
    end else if (i_uop_ready) begin
      valid_r <= '0;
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
    if (!i_rst_n) begin
      redirect_r  <= '0;
      stop_r      <= 1'b0;
      bad_valid_r <= 1'b0;
      bad_r       <= '0;
    end else begin
      redirect_r  <= redirect_next;
      bad_valid_r <= bad_pending && !load_bad;
      bad_r       <= bad_next;
      if (load_bad || (take && fault_kept)) begin
        stop_r <= 1'b1;
      end else if (flush) begin
        stop_r <= 1'b0;
      end
    end
  end

  assign o_uop       = uop_r;
  assign o_uop_valid = i_rst_n ? valid_r : '0;
  assign o_redirect  = i_rst_n ? redirect_r : '0;

`ifndef SYNTHESIS
  // Valid lanes are contiguous from lane 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r & (valid_r + 1'b1)) == '0))
  else $error("micro-op lanes not contiguous: %b", valid_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((i_inst_valid & (i_inst_valid + 1'b1)) == '0))
  else $error("instruction lanes from align not contiguous: %b", i_inst_valid);

  // A bundle holds still until rename takes it or the back end flushes it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (|o_uop_valid) && !i_uop_ready && !flush |=>
                   $stable(
      o_uop_valid
  ) && $stable(
      o_uop
  ))
  else $error("micro-op bundle changed while stalled");

  // A decode redirect comes back in the cycle it is raised
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_redirect.valid && i_redirect.src == SRC_DEC |-> redirect_r.valid)
  else $error("decode redirect arrived that decode did not raise");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) redirect_r.valid |-> !$past(
      redirect_r.valid
  ))
  else $error("decode redirect held for two cycles");
`endif

endmodule
