// P2 overrides by cause and the cost of restarts, for the rate runs
module lk_override_mon
  import lk_pkg::*;
  import lk_l0_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    // High once the back end has matched the warm-up instructions
    input logic              i_measure,
    input logic              i_dual_enable,
    input p0_lookup_t        i_p2,
    input l0_result_t        i_p2_claim,
    input p2_correct_t       i_correct,
    input l0_write_t         i_l0_write,
    input logic              i_l0_flush,
    input redirect_t         i_redirect,
    input restart_t          i_restart,
    input pred_block_t [1:0] i_p2_pred
);

  typedef enum int {
    OVR_L0_MISS,
    OVR_WRONG_START,
    OVR_WRONG_HISTORY,
    OVR_FILL,
    OVR_OTHER
  } override_cause_e;

  localparam int OVR_CAUSES = 5;

  string  prog_name;
  longint overrides;
  longint by_cause        [OVR_CAUSES];

  // L0 misses split by whether the key was ever written since the last flush
  longint miss_cold;
  longint miss_evicted;
  longint start_second;
  bit     key_written     [logic        [PC_W-1:1]];

  // Restarts: cycles from the restart to its first FTQ write, and restart pairs of one block
  longint restarts;
  longint restart_wait;
  longint lone_blocks;
  longint lone_l0_ready;
  bit     restart_pending;
  longint restart_cycles;

  initial begin
    prog_name = "unknown";
    void'($value$plusargs("PROG=%s", prog_name));
    overrides = 0;
    foreach (by_cause[c]) by_cause[c] = 0;
    miss_cold = 0;
    miss_evicted = 0;
    start_second = 0;
    restarts = 0;
    restart_wait = 0;
    lone_blocks = 0;
    lone_l0_ready = 0;
    restart_pending = 0;
    restart_cycles = 0;
  end

  // Cause of one override, from the L0's claim and the pair P2 put in its place
  function automatic override_cause_e cause_of(l0_result_t claim, p2_correct_t want,
                                               logic [1:0] dual_mask);
    logic [1:0] want_valid;
    want_valid = want.blk_valid & dual_mask;
    if (!claim.hit) return OVR_L0_MISS;
    if (claim.pair.start[0] != want.start[0]) return OVR_WRONG_START;
    if (claim.pair.blk_valid[1] && want_valid[1] && (claim.pair.start[1] != want.start[1]))
      return OVR_WRONG_START;
    if (claim.pair.upd[0] != want.pred_upd) return OVR_WRONG_HISTORY;
    if (claim.pair.blk_valid[1] && want_valid[1] && (claim.pair.upd[1] != want.sel_upd))
      return OVR_WRONG_HISTORY;
    if (!claim.pair.blk_valid[1] && want_valid[1]) return OVR_FILL;
    return OVR_OTHER;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n || i_l0_flush) begin
      key_written.delete();
    end else begin
      bit override;
      bit written;
      override = i_correct.valid && !i_correct.misselect;
      written  = i_p2_pred[0].valid && !i_redirect.valid && !i_restart.valid;

      // Overrides
      if (override && i_measure) begin
        override_cause_e cause;
        pc_t last;
        pc_t miss_key;
        cause = cause_of(i_p2_claim, i_correct, {i_dual_enable, 1'b1});
        overrides++;
        by_cause[cause]++;
        if (cause == OVR_WRONG_START && i_p2_claim.pair.start[0] == i_correct.start[0])
          start_second++;
        if (cause == OVR_L0_MISS) begin
          last = i_p2.blk_valid[1] ? i_p2.start[1] : i_p2.start[0];
          miss_key = l0_key_of(last, i_p2.pred_start[L0_PATH_W:1]);
          if (key_written.exists(miss_key[PC_W-1:1])) miss_evicted++;
          else miss_cold++;
        end
      end
      if (i_l0_write.valid) key_written[i_l0_write.key[PC_W-1:1]] = 1'b1;

      // Restarts
      if (restart_pending) restart_cycles++;
      if (written && restart_pending) begin
        restart_pending = 0;
        if (i_measure) begin
          restarts++;
          restart_wait += restart_cycles;
          if (!i_p2_pred[1].valid && i_dual_enable) begin
            lone_blocks++;
            if (!override) lone_l0_ready++;
          end
        end
      end
      if (i_restart.valid && !i_restart.bad) begin
        restart_pending = 1;
        restart_cycles  = 0;
      end
    end
  end

  final begin
    $display(
        "tb_ifu: RATE %s override_causes %0d: l0_miss %0d wrong_start %0d wrong_history %0d fill %0d other %0d",
        prog_name, overrides, by_cause[OVR_L0_MISS], by_cause[OVR_WRONG_START],
        by_cause[OVR_WRONG_HISTORY], by_cause[OVR_FILL], by_cause[OVR_OTHER]);
    $display(
        "tb_ifu: RATE %s override_detail %0d: l0_miss_cold %0d l0_miss_evicted %0d wrong_start_second %0d",
        prog_name, overrides, miss_cold, miss_evicted, start_second);
    $display(
        "tb_ifu: RATE %s restart_cost %0d restarts: ftq_wait_cycles %0d lone_blocks %0d lone_next_in_l0 %0d",
        prog_name, restarts, restart_wait, lone_blocks, lone_l0_ready);
  end

endmodule
