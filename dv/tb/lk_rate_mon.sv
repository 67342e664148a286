// Misselect rate and lost-cycle breakdown for the rate runs
module lk_rate_mon
  import lk_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    // High once the back end has matched the warm-up instructions
    input logic                        i_measure,
    input logic        [DEC_WIDTH-1:0] i_uop_valid,
    input logic                        i_uop_ready,
    input logic                        i_redirect_valid,
    input events_t                     i_events,
    input logic                        i_refill_outstanding,
    input redirect_t                   i_redirect,
    input p0_lookup_t                  i_p2,
    input pred_block_t [          1:0] i_p2_pred,
    input p2_correct_t                 i_correct,
    input logic                        i_ftq_stall,
    input logic                        i_retire_ready,
    // The update queue holding lookups
    input logic                        i_update_hold
);

  typedef enum int {
    CAUSE_NONE,
    CAUSE_BE,
    CAUSE_DEC,
    CAUSE_ALIGN,
    CAUSE_MISSELECT,
    CAUSE_OVERRIDE,
    CAUSE_MISS
  } cause_e;

  localparam int CAUSE_COUNT = 7;

  string        prog_name;
  longint       cycles;
  longint       second_blocks;
  longint       misselects;
  longint       pairs;

  // Cycles in which no micro-op was taken, by the last event since one was
  longint       empty_cycles;
  longint       empty_by       [CAUSE_COUNT];
  longint       empty_backend;
  longint       empty_other;
  cause_e       delivery_cause;

  // Cycles in which P2 wrote no block into the FTQ
  longint       idle_cycles;
  longint       idle_by        [CAUSE_COUNT];
  longint       idle_ftq_full;
  longint       idle_updq;
  longint       idle_update;
  longint       idle_other;
  cause_e       predict_cause;
  logic   [2:0] update_recent;
  longint       update_hold_cycles;

  initial begin
    prog_name = "unknown";
    void'($value$plusargs("PROG=%s", prog_name));
    cycles = 0;
    second_blocks = 0;
    misselects = 0;
    pairs = 0;
    empty_cycles = 0;
    empty_backend = 0;
    empty_other = 0;
    idle_cycles = 0;
    idle_ftq_full = 0;
    idle_updq = 0;
    idle_update = 0;
    idle_other = 0;
    update_hold_cycles = 0;
    foreach (empty_by[c]) begin
      empty_by[c] = 0;
      idle_by[c]  = 0;
    end
  end

  function automatic cause_e redirect_cause(rd_src_e src);
    case (src)
      SRC_DEC:   return CAUSE_DEC;
      SRC_ALIGN: return CAUSE_ALIGN;
      default:   return CAUSE_BE;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivery_cause <= CAUSE_NONE;
      predict_cause  <= CAUSE_NONE;
      update_recent  <= '0;
    end else begin
      bit accepted;
      bit written;
      bit update_busy;
      accepted = i_uop_ready && i_uop_valid[0];
      written = i_p2_pred[0].valid;
      update_busy = |update_recent;

      // Counting
      if (i_measure) begin
        cycles++;
        if (written) begin
          pairs++;
          if (i_p2.valid && i_p2.blk_valid[1]) second_blocks++;
        end
        if (i_events.misselect) misselects++;
        if (i_update_hold) update_hold_cycles++;

        if (!accepted) begin
          empty_cycles++;
          if (i_uop_valid[0]) empty_backend++;
          else if (delivery_cause != CAUSE_NONE) empty_by[delivery_cause]++;
          else if (i_refill_outstanding) empty_by[CAUSE_MISS]++;
          else empty_other++;
        end

        if (!written) begin
          idle_cycles++;
          if (i_ftq_stall && !i_retire_ready) idle_updq++;
          else if (i_ftq_stall) idle_ftq_full++;
          else if (predict_cause != CAUSE_NONE) idle_by[predict_cause]++;
          else if (update_busy) idle_update++;
          else idle_other++;
        end
      end

      // Cause of the next empty cycles: the latest redirect, cache miss or correction
      if (accepted) delivery_cause <= CAUSE_NONE;
      if (i_redirect_valid) delivery_cause <= CAUSE_BE;
      else if (i_events.redirect_dec) delivery_cause <= CAUSE_DEC;
      else if (i_events.redirect_align) delivery_cause <= CAUSE_ALIGN;
      else if (i_events.icache_miss && (delivery_cause != CAUSE_NONE || !accepted))
        delivery_cause <= CAUSE_MISS;

      if (written) predict_cause <= CAUSE_NONE;
      if (i_redirect.valid) predict_cause <= redirect_cause(i_redirect.src);
      else if (i_correct.valid)
        predict_cause <= i_correct.misselect ? CAUSE_MISSELECT : CAUSE_OVERRIDE;
      update_recent <= {update_recent[1:0], i_update_hold};
    end
  end

  final begin
    string rate;
    if (second_blocks == 0) rate = "not measured: no second block after warm-up";
    else rate = $sformatf("%0.2f", 100.0 * real'(misselects) / real'(second_blocks));
    $display("tb_ifu: RATE %s misselect_pct %s (%0d misselects, %0d second blocks, %0d pairs)",
             prog_name, rate, misselects, second_blocks, pairs);
    $display(
        "tb_ifu: RATE %s empty_cycles %0d of %0d: redirect_be %0d redirect_dec %0d redirect_align %0d cache_miss %0d backend %0d unattributed %0d",
        prog_name, empty_cycles, cycles, empty_by[CAUSE_BE], empty_by[CAUSE_DEC],
        empty_by[CAUSE_ALIGN], empty_by[CAUSE_MISS], empty_backend, empty_other);
    $display(
        "tb_ifu: RATE %s idle_cycles %0d of %0d: redirect_be %0d redirect_dec %0d redirect_align %0d misselect %0d override %0d ftq_full %0d updq_stall %0d table_update %0d other %0d",
        prog_name, idle_cycles, cycles, idle_by[CAUSE_BE], idle_by[CAUSE_DEC],
        idle_by[CAUSE_ALIGN], idle_by[CAUSE_MISSELECT], idle_by[CAUSE_OVERRIDE], idle_ftq_full,
        idle_updq, idle_update, idle_other);
    $display("tb_ifu: RATE %s update_hold %0d cycles of %0d", prog_name, update_hold_cycles, cycles);
    $display(
        "tb_ifu: RATE %s bank_conflict not measured: no observation point shows the cache bank arbitration",
        prog_name);
  end

endmodule
