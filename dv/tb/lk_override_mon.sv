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
    input pred_block_t [1:0] i_p2_pred,
    input sel_entry_t  [1:0] i_sel
);

  // The ways an L0 claim can differ from P2's pair. The last four are a claimed second block
  // where P2 finds no C2, by the reason C2 is missing.
  typedef enum int {
    OVR_L0_MISS,
    OVR_WRONG_START,
    OVR_WRONG_HISTORY,
    OVR_SEL_INVALID,
    OVR_INDIRECT_EXIT,
    OVR_LONG_MISS,
    OVR_DUAL_OFF,
    OVR_UNNAMED
  } override_cause_e;

  localparam int OVR_CAUSES = 8;
  localparam int UNNAMED_PRINT_MAX = 5;

  string  prog_name;
  longint overrides;
  longint by_cause        [OVR_CAUSES];

  // L0 misses split by whether the key was ever written since the last flush
  longint miss_cold;
  longint miss_evicted;
  longint start_second;
  bit     key_written     [logic        [PC_W-1:1]];
  logic   dual_enable_p1;
  longint unnamed_seen;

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
    dual_enable_p1 = 1'b0;
    unnamed_seen = 0;
  end

  // Cause of one override, from the L0's claim and the pair P2 put in its place. Z is the last
  // block P2 wrote, whose select entry chose C2.
  function automatic override_cause_e cause_of(l0_result_t claim, p2_correct_t want,
                                               logic dual_claim, logic dual_now);
    int         last;
    logic       second_claimed;
    logic       second_wanted;
    slot_type_e exit_type;
    last = i_p2_pred[1].valid ? 1 : 0;
    second_claimed = claim.pair.blk_valid[1] && dual_claim;
    second_wanted = want.blk_valid[1] && dual_now;
    if (!claim.hit) return OVR_L0_MISS;
    if (claim.pair.start[0] != want.start[0]) return OVR_WRONG_START;
    if (second_claimed && second_wanted && (claim.pair.start[1] != want.start[1]))
      return OVR_WRONG_START;
    if (claim.pair.upd[0] != want.pred_upd) return OVR_WRONG_HISTORY;
    if (second_claimed && second_wanted && (claim.pair.upd[1] != want.sel_upd))
      return OVR_WRONG_HISTORY;
    if (!second_claimed || second_wanted) return OVR_UNNAMED;

    // A second block claimed where there is no C2
    exit_type = i_p2_pred[last].types[i_p2_pred[last].exit_slot];
    if (!dual_now) return OVR_DUAL_OFF;
    if (i_p2_pred[last].exit_valid && exit_type inside {SLOT_ICALL, SLOT_IJUMP})
      return OVR_INDIRECT_EXIT;
    // An entry with neither the block's own tag nor the shared tag of its exit gives no second
    // block, as an invalid one does. Both come from the history update of its full prediction.
    if (!i_sel[last].valid || !lk_pred_model::sel_tag_serves(
            i_sel[last].tag, i_p2_pred[last].start, i_p2_pred[last].upd
        ))
      return OVR_SEL_INVALID;
    if (i_sel[last].code == SEL_LONG && !i_p2_pred[last].btb_hit) return OVR_LONG_MISS;
    return OVR_UNNAMED;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n || i_l0_flush) begin
      key_written.delete();
    end else begin
      bit override;
      bit written;
      override = i_correct.valid && !i_correct.misselect;
      written  = i_p2_pred[0].valid && !i_redirect.valid && !i_restart.valid;

      // Every override needs a named cause, counted after the warm-up
      if (override) begin
        override_cause_e cause;
        pc_t last;
        pc_t miss_key;
        cause = cause_of(i_p2_claim, i_correct, dual_enable_p1, i_dual_enable);
        if (cause == OVR_UNNAMED) begin
          unnamed_seen++;
          if (unnamed_seen <= UNNAMED_PRINT_MAX)
            $display(
                "[override_mon] claim hit %0b %b %h %h upd %0d/%0b %0d/%0b, P2 pair %b %h %h upd %0d/%0b %0d/%0b",
                i_p2_claim.hit,
                i_p2_claim.pair.blk_valid,
                i_p2_claim.pair.start[0],
                i_p2_claim.pair.start[1],
                i_p2_claim.pair.upd[0].nt_count,
                i_p2_claim.pair.upd[0].taken,
                i_p2_claim.pair.upd[1].nt_count,
                i_p2_claim.pair.upd[1].taken,
                i_correct.blk_valid,
                i_correct.start[0],
                i_correct.start[1],
                i_correct.pred_upd.nt_count,
                i_correct.pred_upd.taken,
                i_correct.sel_upd.nt_count,
                i_correct.sel_upd.taken
            );
          $error("[override_mon] P2 overrode a claim that differs from its pair in no named way");
        end
        if (i_measure) begin
          overrides++;
          by_cause[cause]++;
        end
        if (i_measure && cause == OVR_WRONG_START && i_p2_claim.pair.start[0] == i_correct.start[0])
          start_second++;
        if (i_measure && cause == OVR_L0_MISS) begin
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
    dual_enable_p1 = i_dual_enable;
  end

  final begin
    $display(
        "tb_ifu: RATE %s override_causes %0d: l0_miss %0d wrong_start %0d wrong_history %0d sel_invalid %0d indirect_exit %0d long_miss %0d dual_off %0d unnamed %0d",
        prog_name, overrides, by_cause[OVR_L0_MISS], by_cause[OVR_WRONG_START],
        by_cause[OVR_WRONG_HISTORY], by_cause[OVR_SEL_INVALID], by_cause[OVR_INDIRECT_EXIT],
        by_cause[OVR_LONG_MISS], by_cause[OVR_DUAL_OFF], by_cause[OVR_UNNAMED]);
    $display(
        "tb_ifu: RATE %s override_detail %0d: l0_miss_cold %0d l0_miss_evicted %0d wrong_start_second %0d",
        prog_name, overrides, miss_cold, miss_evicted, start_second);
    $display(
        "tb_ifu: RATE %s restart_cost %0d restarts: ftq_wait_cycles %0d lone_blocks %0d lone_next_in_l0 %0d",
        prog_name, restarts, restart_wait, lone_blocks, lone_l0_ready);
  end

endmodule
