// Misselect rate and lost-cycle breakdown for the rate runs
module lk_rate_mon
  import lk_pkg::*;
  import lk_pred_model::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    // High once the back end has matched the warm-up instructions or the rate marker
    input logic                        i_measure,
    input uop_t        [DEC_WIDTH-1:0] i_uop,
    input logic        [DEC_WIDTH-1:0] i_uop_valid,
    input logic                        i_uop_ready,
    input logic                        i_redirect_valid,
    input events_t                     i_events,
    input logic                        i_refill_outstanding,
    input redirect_t                   i_redirect,
    input p0_lookup_t                  i_p2,
    input pred_block_t [          1:0] i_p2_pred,
    input ftq_idx_t                    i_wr_idx,
    input p2_correct_t                 i_correct,
    input logic                        i_ftq_stall,
    input logic                        i_retire_ready,
    // The update queue holding lookups
    input logic                        i_update_hold,
    // The model's misselect of the cycle before, with its cause
    input logic                        i_ms_valid,
    input logic                        i_ms_restart,
    input logic                        i_ms_history,
    input misselect_cause_e            i_ms_cause
);

  typedef enum int {
    CAUSE_NONE,
    CAUSE_BE,
    CAUSE_DEC,
    CAUSE_ALIGN,
    CAUSE_MISSELECT,
    CAUSE_OVERRIDE
  } cause_e;

  localparam int CAUSE_COUNT = 6;
  localparam int LAG_MAX = 63;

  // Where the front end stood in a cycle with no micro-op taken and no redirect pending
  typedef enum int {
    FETCH_PREDICTOR,
    FETCH_MISS,
    FETCH_ITLB,
    FETCH_BANK,
    FETCH_LATE
  } fetch_e;

  localparam int FETCH_COUNT = 5;

  string        prog_name;
  longint       cycles;
  longint       second_blocks;
  longint       misselects;
  // Misselects by kind of pair (0 ordinary, 1 restart) and cause, counted on the event
  longint       misselect_by   [2] [MS_CAUSES];
  longint       misselect_unseen;
  longint       misselect_history [2];
  longint       pairs;

  // Cycles in which no micro-op was taken, by the redirect whose restart block has not delivered
  // yet, or else by what the next block waits on
  longint       empty_cycles;
  longint       empty_by       [CAUSE_COUNT];
  longint       empty_backend;
  cause_e       delivery_cause;
  longint       restart_cycle;
  bit           restart_next;

  // Blocks as written into the FTQ, and the block of the last micro-op taken
  longint       write_cycle    [FTQ_ENTRIES];
  logic         write_pair     [FTQ_ENTRIES];
  slot_t        block_end      [FTQ_ENTRIES] [2];
  bit           block_falls    [FTQ_ENTRIES] [2];
  bit           block_restart  [FTQ_ENTRIES];
  ftq_idx_t     last_block;
  bit           last_block_valid;
  bit           last_block_done;
  bit           last_fault;
  longint       last_accept_cycle;
  longint       cycles_total;
  longint       last_miss_cycle;
  longint       last_itlb_cycle;
  longint       last_bank_cycle;

  // Empty cycles waiting on the next block, by what was seen and how long ago it was written.
  // Those earlier than the shortest lag from FTQ write to delivery waited on the predictor.
  longint       empty_align_pair;
  longint       empty_block_split;
  longint       empty_fetch_fault;
  longint       empty_unwritten;
  longint       empty_by_lag   [FETCH_COUNT] [LAG_MAX+1];
  longint       lag_min;
  longint       bank_conflicts;
  longint       lag_restart;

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
    misselect_by = '{default: 0};
    misselect_unseen = 0;
    misselect_history = '{default: 0};
    pairs = 0;
    empty_cycles = 0;
    empty_backend = 0;
    empty_align_pair = 0;
    empty_block_split = 0;
    empty_fetch_fault = 0;
    empty_unwritten = 0;
    lag_min = -1;
    lag_restart = -1;
    bank_conflicts = 0;
    foreach (empty_by_lag[f, l]) empty_by_lag[f][l] = 0;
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

  function automatic string cause_name(misselect_cause_e cause);
    case (cause)
      MS_EXIT_CHANGED:  return "exit_changed";
      MS_TURNED_WEAK:   return "turned_weak";
      MS_OTHER_UPDATE:  return "other_update";
      MS_LONG_TARGET:   return "long_target";
      MS_ALIAS:         return "alias";
      MS_FIRST_CHANGED: return "first_changed";
      default:          return "unnamed";
    endcase
  endfunction

  // The slot of the last halfword a block can deliver. A 32-bit instruction in the last slot of
  // a block that falls through belongs to the next block, so one slot earlier also ends it.
  function automatic slot_t end_slot(pred_block_t block);
    if (block.exit_valid) return block.exit_slot;
    return slot_t'(block.nslots - 1);
  endfunction

  function automatic bit ends_block(uop_t u);
    slot_t last;
    last = block_end[u.ftq.entry][u.ftq.pos];
    return u.slot == last || (block_falls[u.ftq.entry][u.ftq.pos] && u.slot + 1'b1 == last);
  endfunction

  function automatic cause_e redirect_cause(rd_src_e src);
    case (src)
      SRC_DEC:   return CAUSE_DEC;
      SRC_ALIGN: return CAUSE_ALIGN;
      default:   return CAUSE_BE;
    endcase
  endfunction

  // The block a micro-op would come from next: the rest of the last block, the second block of
  // its pair, or the first block of the next entry
  task automatic charge_fetch();
    ftq_idx_t next;
    longint lag;
    longint since;
    fetch_e cause;
    if (!last_block_valid) begin
      empty_unwritten++;
      return;
    end
    if (last_fault) begin
      empty_fetch_fault++;
      return;
    end
    if (!last_block_done) begin
      empty_block_split++;
      return;
    end
    if (last_block.pos == 1'b0 && write_pair[last_block.entry]) begin
      empty_align_pair++;
      return;
    end
    next.entry = last_block.entry + 1'b1;
    next.pos = 1'b0;
    if (write_cycle[next.entry] <= write_cycle[last_block.entry]) begin
      empty_unwritten++;
      return;
    end
    lag = cycles_total - write_cycle[next.entry];
    since = write_cycle[next.entry] < last_accept_cycle ? write_cycle[next.entry] : last_accept_cycle;
    if (i_refill_outstanding || last_miss_cycle >= since) cause = FETCH_MISS;
    else if (last_itlb_cycle >= since) cause = FETCH_ITLB;
    else if (last_bank_cycle >= since) cause = FETCH_BANK;
    else cause = FETCH_LATE;
    empty_by_lag[cause][lag > LAG_MAX ? LAG_MAX : lag]++;
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivery_cause = CAUSE_NONE;
      predict_cause  <= CAUSE_NONE;
      update_recent  <= '0;
      restart_cycle = 0;
      restart_next = 0;
      cycles_total = 0;
      last_block_valid = 0;
      last_fault = 0;
      last_block_done = 0;
      last_accept_cycle = 0;
      last_miss_cycle = -1;
      last_itlb_cycle = -1;
      last_bank_cycle = -1;
      foreach (write_cycle[e]) begin
        write_cycle[e] = -1;
        write_pair[e]  = 0;
        block_restart[e] = 0;
      end
    end else begin
      bit accepted;
      bit written;
      bit update_busy;
      accepted = i_uop_ready && i_uop_valid[0] && !i_redirect_valid;
      written = i_p2_pred[0].valid;
      update_busy = |update_recent;
      cycles_total++;

      // Counting
      if (i_measure) begin
        cycles++;
        if (written) begin
          pairs++;
          if (i_p2.valid && i_p2.blk_valid[1]) second_blocks++;
        end
        if (i_events.misselect) begin
          misselects++;
          // One the model did not judge a misselect has no cause
          if (!i_ms_valid) misselect_unseen++;
          else misselect_by[i_ms_restart][i_ms_cause]++;
          if (i_ms_valid && i_ms_history) misselect_history[i_ms_restart]++;
        end
        if (i_events.bank_conflict) bank_conflicts++;
        if (i_update_hold) update_hold_cycles++;

        if (!accepted) begin
          empty_cycles++;
          if (i_redirect_valid) empty_by[CAUSE_BE]++;
          else if (i_uop_valid[0]) empty_backend++;
          else if (delivery_cause != CAUSE_NONE) empty_by[delivery_cause]++;
          else charge_fetch();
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

      // Blocks written, and the shortest lag from a write to the first micro-op of its block
      if (written) begin
        write_cycle[i_wr_idx.entry] = cycles_total;
        block_restart[i_wr_idx.entry] = restart_next;
        restart_next = 0;
        write_pair[i_wr_idx.entry] = i_p2_pred[1].valid;
        for (int k = 0; k < 2; k++) begin
          block_end[i_wr_idx.entry][k]   = end_slot(i_p2_pred[k]);
          block_falls[i_wr_idx.entry][k] = !i_p2_pred[k].exit_valid;
        end
      end
      if (accepted) begin
        for (int lane = 0; lane < DEC_WIDTH; lane++) begin
          if (i_uop_valid[lane]) begin
            // A block written after the redirect ends its wait
            if (write_cycle[i_uop[lane].ftq.entry] > restart_cycle) delivery_cause = CAUSE_NONE;
            if (i_measure && write_cycle[i_uop[lane].ftq.entry] >= 0 &&
                (!last_block_valid || i_uop[lane].ftq != last_block)) begin
              longint lag;
              lag = cycles_total - write_cycle[i_uop[lane].ftq.entry];
              if (block_restart[i_uop[lane].ftq.entry] && i_uop[lane].ftq.pos == 1'b0) begin
                if (lag_restart < 0 || lag < lag_restart) lag_restart = lag;
              end else begin
                if (lag_min < 0 || lag < lag_min) lag_min = lag;
              end
            end
            last_block = i_uop[lane].ftq;
            last_block_valid = 1;
            last_block_done = ends_block(i_uop[lane]);
            last_fault = i_uop[lane].exc.valid;
          end
        end
        last_accept_cycle = cycles_total;
      end
      if (i_events.icache_miss) last_miss_cycle = cycles_total;
      if (i_events.itlb_miss) last_itlb_cycle = cycles_total;
      if (i_events.bank_conflict) last_bank_cycle = cycles_total;

      // A redirect that wins charges the empty cycles until its restart block delivers. Blocks
      // after the named one are dropped, and the named one ends at the named slot.
      if (i_redirect.valid) begin
        delivery_cause = redirect_cause(i_redirect.src);
        restart_cycle = cycles_total;
        restart_next = 1;
        write_cycle[i_redirect.ftq.entry+1'b1] = -1;
        if (i_redirect.ftq.pos == 1'b0) write_pair[i_redirect.ftq.entry] = 0;
        block_end[i_redirect.ftq.entry][i_redirect.ftq.pos] = i_redirect.slot;
        block_falls[i_redirect.ftq.entry][i_redirect.ftq.pos] = 0;
      end

      if (written) predict_cause <= CAUSE_NONE;
      if (i_redirect.valid) predict_cause <= redirect_cause(i_redirect.src);
      else if (i_correct.valid)
        predict_cause <= i_correct.misselect ? CAUSE_MISSELECT : CAUSE_OVERRIDE;
      update_recent <= {update_recent[1:0], i_update_hold};
    end
  end

  final begin
    string rate;
    longint fetch_total[FETCH_COUNT];
    longint misselect_below;
    if (second_blocks == 0) rate = "not measured: no second block after warm-up";
    else rate = $sformatf("%0.2f", 100.0 * real'(misselects) / real'(second_blocks));
    $display("tb_ifu: RATE %s misselect_pct %s (%0d misselects, %0d second blocks, %0d pairs)",
             prog_name, rate, misselects, second_blocks, pairs);
    // A directed run can require the misselect rate after warm-up below a whole percentage
    if ($value$plusargs("MISSELECT_BELOW=%d", misselect_below)) begin
      if (second_blocks == 0) begin
        $display("tb_ifu: FAIL %s: no second block after warm-up to check the misselect rate",
                 prog_name);
        $error("tb_ifu: misselect rate not measured");
      end else if (100 * misselects >= misselect_below * second_blocks) begin
        $display("tb_ifu: FAIL %s: misselect rate %s%% after warm-up, not below %0d%%", prog_name,
                 rate, misselect_below);
        $error("tb_ifu: misselect rate %s%% not below %0d%%", rate, misselect_below);
      end
    end
    // Waits shorter than the shortest write-to-delivery lag are the predictor's
    fetch_total = '{default: 0};
    foreach (empty_by_lag[f, l]) begin
      if (lag_min >= 0 && l < lag_min) fetch_total[FETCH_PREDICTOR] += empty_by_lag[f][l];
      else fetch_total[f] += empty_by_lag[f][l];
    end
    $display(
        "tb_ifu: RATE %s empty_cycles %0d of %0d: redirect_be %0d redirect_dec %0d redirect_align %0d backend %0d predictor %0d cache_miss %0d itlb_miss %0d bank_conflict %0d align_pair %0d block_split %0d fetch_fault %0d fetch_late %0d",
        prog_name, empty_cycles, cycles, empty_by[CAUSE_BE], empty_by[CAUSE_DEC],
        empty_by[CAUSE_ALIGN], empty_backend, fetch_total[FETCH_PREDICTOR] + empty_unwritten,
        fetch_total[FETCH_MISS], fetch_total[FETCH_ITLB], fetch_total[FETCH_BANK],
        empty_align_pair, empty_block_split, empty_fetch_fault, fetch_total[FETCH_LATE]);
    $display(
        "tb_ifu: RATE %s delivery_lag %0d cycles at least from an FTQ write to the first micro-op of its block, %0d for the first block after a redirect",
        prog_name, lag_min, lag_restart);
    $display(
        "tb_ifu: RATE %s idle_cycles %0d of %0d: redirect_be %0d redirect_dec %0d redirect_align %0d misselect %0d override %0d ftq_full %0d updq_stall %0d table_update %0d other %0d",
        prog_name, idle_cycles, cycles, idle_by[CAUSE_BE], idle_by[CAUSE_DEC],
        idle_by[CAUSE_ALIGN], idle_by[CAUSE_MISSELECT], idle_by[CAUSE_OVERRIDE], idle_ftq_full,
        idle_updq, idle_update, idle_other);
    for (int kind = 0; kind < 2; kind++) begin
      string line;
      longint total;
      total = 0;
      line  = "";
      for (int c = 0; c < MS_CAUSES; c++) begin
        longint count;
        count = misselect_by[kind][c];
        if (c == MS_UNNAMED && kind == 0) count += misselect_unseen;
        total += count;
        line = {line, $sformatf(" %s %0d", cause_name(misselect_cause_e'(c)), count)};
      end
      $display("tb_ifu: RATE %s misselect_%s %0d:%s, other_history %0d", prog_name,
               kind ? "restart" : "ordinary", total, line, misselect_history[kind]);
    end
    $display("tb_ifu: RATE %s bank_conflict %0d cycles", prog_name, bank_conflicts);
    $display("tb_ifu: RATE %s update_hold %0d cycles of %0d", prog_name, update_hold_cycles, cycles);
  end

endmodule
