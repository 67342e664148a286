// What follows each fence.i in the rate runs, from the ports and the redirect observation points

// A round runs from one fence.i redirect to the next. Only rounds whose fence.i came after the
// rate marker count, and the last round, which no fence.i closes, is dropped. The first
// +FENCE_TRACE rounds (3 unless given) are printed event by event.
module lk_fence_mon
  import lk_pkg::*;
(
          lk_ifu_ports.monitor       ports,
    input logic                      i_measure,
    input longint                    i_matched,
    input redirect_t                 i_win_redirect,
    input int_redirect_t             i_align_redirect,
    input pred_block_t         [1:0] i_p2_pred,
    input ftq_idx_t                  i_wr_idx
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int PATTERNS_SHOWN = 5;
  // A bank conflict this many cycles or fewer after an R beat is counted as near a fill
  localparam int FILL_NEAR = 4;

  typedef logic [PADDR_W-LINE_OFF_W-1:0] pline_t;

  typedef enum int {
    F_BE,
    F_BE_OTHER,
    F_ALIGN,
    F_ALIGN_RAISED,
    F_DEC,
    F_REFILLS,
    F_USED,
    F_UNUSED,
    F_REPEAT,
    F_CUT,
    F_BANK,
    F_BANK_FILL,
    F_CYCLES,
    F_INSTS
  } field_e;

  localparam int FIELDS = 14;
  string field_names[FIELDS] = '{
      "be_redirects",
      "be_other",
      "align_redirects",
      "align_raised",
      "dec_redirects",
      "refills",
      "refills_used",
      "refills_unused",
      "refills_repeat",
      "refills_cut",
      "bank_conflict",
      "bank_near_fill",
      "cycles",
      "instructions"
  };

  string prog_name;
  int trace_rounds;
  longint cycle;

  // Round in progress
  bit open;
  bit open_measured;
  longint round_start;
  longint round_matched;
  longint round_count[FIELDS];
  string round_events[$];
  longint round_event_at[$];
  pline_t round_refill_line[$];
  longint round_refill_cycle[$];
  longint line_first_use[pline_t];
  longint line_last_use[pline_t];
  int rounds;
  longint totals[FIELDS];
  int patterns[string];

  // Block starts as written into the FTQ, to name the block of an align redirect
  pc_t block_start[FTQ_ENTRIES][2];

  // Port state
  bit refill_busy[IDS];
  longint last_beat_cycle;
  longint bank_run_start;
  longint bank_run_end;

  function automatic pline_t line_of(logic [XLEN-1:0] addr);
    return addr[PADDR_W-1:LINE_OFF_W];
  endfunction

  function automatic int busy_refills();
    int busy;
    busy = 0;
    foreach (refill_busy[id]) busy += int'(refill_busy[id]);
    return busy;
  endfunction

  function automatic string kind_name(rd_kind_e kind);
    case (kind)
      RD_BRANCH:   return "branch";
      RD_TRAP:     return "trap";
      RD_TRAP_RET: return "trap return";
      RD_FENCE_I:  return "fence.i";
      RD_SFENCE:   return "sfence.vma";
      default:     return "unknown";
    endcase
  endfunction

  task automatic note_at(longint at, string text);
    if (rounds < trace_rounds) begin
      round_events.push_back($sformatf("+%0d %s", at - round_start, text));
      round_event_at.push_back(at);
    end
  endtask

  task automatic note(string text);
    note_at(cycle, text);
  endtask

  // Consecutive bank-conflict cycles go into one trace line
  task automatic flush_bank_run();
    if (bank_run_start < 0) return;
    if (bank_run_end == bank_run_start) note_at(bank_run_start, "bank conflict");
    else
      note_at(bank_run_start, $sformatf(
              "bank conflict for %0d cycles, to +%0d",
              bank_run_end - bank_run_start + 1,
              bank_run_end - round_start
              ));
    bank_run_start = -1;
  endtask

  task automatic use_line(pline_t line);
    if (!line_first_use.exists(line)) line_first_use[line] = cycle;
    line_last_use[line] = cycle;
  endtask

  function automatic bit used_after(pline_t line, longint from);
    return line_last_use.exists(line) && line_last_use[line] >= from;
  endfunction

  // A refill is used when its line delivers a micro-op after its request in the same round
  task automatic close_round();
    bit seen[pline_t];
    string key;
    flush_bank_run();
    foreach (round_refill_line[i]) begin
      pline_t line;
      line = round_refill_line[i];
      if (seen.exists(line)) round_count[F_REPEAT]++;
      else if (used_after(line, round_refill_cycle[i])) round_count[F_USED]++;
      else round_count[F_UNUSED]++;
      seen[line] = 1;
    end
    round_count[F_CYCLES] = cycle - round_start;
    round_count[F_INSTS] = i_matched - round_matched;
    key = $sformatf(
        "be %0d align %0d refills %0d (used %0d) bank %0d",
        round_count[F_BE],
        round_count[F_ALIGN],
        round_count[F_REFILLS],
        round_count[F_USED],
        round_count[F_BANK]
    );
    if (rounds < trace_rounds) begin
      foreach (round_refill_line[i])
      note_at(round_refill_cycle[i], $sformatf(
              "refill of line %h, %s",
              {
                round_refill_line[i], 6'b0
              },
              used_after(
                  round_refill_line[i], round_refill_cycle[i]
              ) ? $sformatf(
                  "used from +%0d to +%0d",
                  line_first_use[round_refill_line[i]] - round_start,
                  line_last_use[round_refill_line[i]] - round_start
              ) : "not used after it in the round"
              ));
      $display("tb_ifu: FENCE %s round %0d at cycle %0d, %0d cycles, %0d instructions: %s",
               prog_name, rounds, round_start, round_count[F_CYCLES], round_count[F_INSTS], key);
      // Bank-conflict runs are noted when they end, so events are put in cycle order here
      for (longint at = round_start; at <= cycle; at++) begin
        foreach (round_events[i])
        if (round_event_at[i] == at)
          $display("tb_ifu: FENCE %s round %0d %s", prog_name, rounds, round_events[i]);
      end
    end
    if (patterns.exists(key)) patterns[key]++;
    else patterns[key] = 1;
    foreach (totals[f]) totals[f] += round_count[f];
    rounds++;
  endtask

  task automatic open_round();
    open = 1;
    open_measured = i_measure;
    round_start = cycle;
    round_matched = i_matched;
    foreach (round_count[f]) round_count[f] = 0;
    round_events.delete();
    round_event_at.delete();
    round_refill_line.delete();
    round_refill_cycle.delete();
    line_first_use.delete();
    line_last_use.delete();
    bank_run_start = -1;
  endtask

  task automatic watch();
    bit fence;
    fence = ports.redirect_valid && ports.redirect.kind == RD_FENCE_I;
    if (fence) begin
      if (open && open_measured) close_round();
      open_round();
    end
    if (!(open && open_measured)) return;

    // Redirects: back end at the ports, align and decode as they won and as align raised them
    if (ports.redirect_valid) begin
      round_count[F_BE]++;
      if (!fence) round_count[F_BE_OTHER]++;
      note($sformatf(
           "back-end %s redirect to %h%s",
           kind_name(
               ports.redirect.kind
           ),
           ports.redirect.target,
           fence ? $sformatf(
               ", %0d refills in flight", busy_refills()
           ) : ""
           ));
      if (fence) round_count[F_CUT] = busy_refills();
    end
    if (i_align_redirect.valid) round_count[F_ALIGN_RAISED]++;
    if (i_win_redirect.valid && i_win_redirect.src == SRC_ALIGN) begin
      round_count[F_ALIGN]++;
      note($sformatf(
           "align redirect to %h, block %h slot %0d%s",
           i_win_redirect.target,
           block_start[i_win_redirect.ftq.entry][i_win_redirect.ftq.pos],
           i_win_redirect.slot,
           i_win_redirect.refetch ? ", refetch" : ""
           ));
    end

    // Blocks P2 writes, as predicted
    for (int k = 0; k < 2; k++) begin
      if (i_p2_pred[k].valid)
        note($sformatf(
             "P2 writes block %h, %s",
             i_p2_pred[k].start,
             i_p2_pred[k].exit_valid ? $sformatf(
                 "exit at slot %0d to %h", i_p2_pred[k].exit_slot, i_p2_pred[k].next
             ) : $sformatf(
                 "falls through to %h", i_p2_pred[k].next
             )
             ));
    end
    if (i_win_redirect.valid && i_win_redirect.src == SRC_DEC) begin
      round_count[F_DEC]++;
      note($sformatf("decode redirect to %h", i_win_redirect.target));
    end

    // Refills and bank conflicts
    if (ports.arvalid && ports.arready) begin
      round_count[F_REFILLS]++;
      round_refill_line.push_back(line_of(64'(ports.ar.addr)));
      round_refill_cycle.push_back(cycle);
    end
    if (ports.events.bank_conflict) begin
      round_count[F_BANK]++;
      if (last_beat_cycle >= 0 && cycle - last_beat_cycle <= FILL_NEAR) round_count[F_BANK_FILL]++;
      if (bank_run_start >= 0 && bank_run_end == cycle - 1) bank_run_end = cycle;
      else begin
        flush_bank_run();
        bank_run_start = cycle;
        bank_run_end   = cycle;
      end
    end

    // Lines that delivered micro-ops, and the first micro-op of the round
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      uop_t u;
      if (!(ports.uop_valid[lane] && ports.uop_ready && !ports.redirect_valid)) continue;
      u = ports.uop[lane];
      if (line_first_use.size() == 0) note($sformatf("first micro-op taken, pc %h", u.pc));
      use_line(line_of(u.pc));
      use_line(line_of(u.pc + (u.rvc ? 64'd1 : 64'd3)));
    end
  endtask

  task automatic watch_blocks();
    ftq_idx_t idx;
    idx = i_wr_idx;
    for (int k = 0; k < 2; k++) begin
      if (i_p2_pred[k].valid) block_start[idx.entry][k] = i_p2_pred[k].start;
    end
  endtask

  task automatic watch_ports();
    if (ports.arvalid && ports.arready) refill_busy[int'(ports.ar.id)] = 1;
    if (ports.rvalid && ports.rready) begin
      last_beat_cycle = cycle;
      if (ports.r.last) refill_busy[int'(ports.r.id)] = 0;
    end
  endtask

  initial begin
    prog_name = "unknown";
    void'($value$plusargs("PROG=%s", prog_name));
    trace_rounds = 3;
    void'($value$plusargs("FENCE_TRACE=%d", trace_rounds));
    cycle  = 0;
    rounds = 0;
    open   = 0;
    foreach (totals[f]) totals[f] = 0;
  end

  always @(posedge ports.clk) begin
    cycle++;
    if (!ports.rst_n) begin
      open = 0;
      foreach (refill_busy[id]) refill_busy[id] = 0;
      last_beat_cycle = -1;
      bank_run_start  = -1;
    end else begin
      watch();
      watch_ports();
      watch_blocks();
    end
  end

  final begin
    string line;
    string keys [$];
    line = $sformatf("tb_ifu: RATE %s fence_rounds %0d:", prog_name, rounds);
    foreach (field_names[f]) line = {line, $sformatf(" %s %0d", field_names[f], totals[f])};
    $display("%s", line);
    foreach (patterns[key]) keys.push_back(key);
    keys.sort() with (-patterns[item]);
    foreach (keys[i]) begin
      if (i >= PATTERNS_SHOWN) break;
      $display("tb_ifu: FENCE %s %0d rounds of %s", prog_name, patterns[keys[i]], keys[i]);
    end
  end

endmodule
