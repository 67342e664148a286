// Fetch target queue: 32 entries, each holding the pair of blocks that P2 wrote
// in one cycle. Flops keep what fetch, prefetch, align and the pointers read
// every cycle, and the fields that only retire and redirect recovery read sit in
// register files (lk_ftq_store) that we read one cycle ahead. A redirect
// truncates the named block and frees every younger entry, and retired blocks
// leave in order, two a cycle, into the update queue.
module lk_ftq
  import lk_pkg::*;
  import lk_ftq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Predictor side
    input  pred_block_t   [1:0] i_p2_pred,
    output ftq_idx_t            o_wr_idx,
    output logic                o_stall,
    output logic                o_restart_ok,
    input  ftq_idx_t            i_hist_rd_idx,
    output ftq_recover_t        o_hist_rd,
    output retire_block_t [1:0] o_retire,
    input  logic                i_retire_ready,

    // Redirect and restart
    input redirect_t i_redirect,
    input restart_t  i_restart,
    input logic      i_prefetch_enable,

    // Fetch side
    output fetch_req_t          o_fetch_req,
    input  logic                i_fetch_ready,
    output probe_t              o_probe,
    input  logic                i_probe_ready,
    input  ftq_idx_t      [1:0] i_align_rd_idx,
    output ftq_pred_t     [1:0] o_align_rd,
    input  align_actual_t [1:0] i_align_actual,

    // Back-end retire
    input logic     i_retire_valid,
    input ftq_idx_t i_retire_ftq
);


  localparam int STALL_LEVEL = FTQ_ENTRIES - 3;

  typedef logic [FTQ_ENTRY_W-1:0] entry_t;

  // Per-block state
  ftq_blk_t                         blk_r          [FTQ_ENTRIES] [2];
  logic        [          1:0]      written_r      [FTQ_ENTRIES];
  logic                             seen_r         [FTQ_ENTRIES] [2];
  logic                             cut_r          [FTQ_ENTRIES] [2];
  logic                             cut_exec_r     [FTQ_ENTRIES] [2];
  logic                             cut_taken_r    [FTQ_ENTRIES] [2];
  slot_t                            cut_slot_r     [FTQ_ENTRIES] [2];
  pc_t                              cut_next_r     [FTQ_ENTRIES] [2];

  // Pointers
  ftq_eptr_t                        head_r;
  ftq_eptr_t                        wr_r;
  ftq_eptr_t                        fetch_r;
  ftq_bptr_t                        ret_r;
  ftq_bptr_t                        ret_end_r;

  // Occupancy
  logic        [FTQ_ENTRY_W:0]      count;
  entry_t                           named_offset;
  logic                             named_live;
  ftq_eptr_t                        named_ptr;
  ftq_eptr_t                        wr_base;
  ftq_eptr_t                        restart_count;
  logic                             redirect_live;
  logic                             p2_write;
  logic                             bad_write;

  // Retire
  ftq_bptr_t                        retire_named;
  ftq_bptr_t                        retire_end;
  ftq_bptr_t                        ret_end_nxt;
  ftq_bptr_t                        move0;
  ftq_bptr_t                        move1;
  logic                             move0_valid;
  logic                             move1_valid;
  logic                             retire_take;
  ftq_bptr_t                        ret_nxt;
  logic                             ret_nxt_second;
  entry_t                           ahead_entry;

  // Register files
  ftq_blk_t    [          1:0]      p2_blk;
  logic                             late_write;
  entry_t                           late_entry;
  logic        [          1:0]      late_mask;
  ftq_late_t   [          1:0]      late_data;
  logic        [          1:0]      actual_seen;
  ftq_late_t   [          1:0][1:0] late_rd;
  ftq_actual_t [          1:0][1:0] actual_rd;
  ftq_rec_t    [          1:0]      rec_rd;

  // Fetch and prefetch
  logic                             fetch_take;
  ftq_eptr_t                        fetch_next;
  ftq_bptr_t                        probe_idx;
  logic                             unused_inputs;

  assign count = wr_r - head_r;
  assign o_wr_idx.entry = wr_r[FTQ_ENTRY_W-1:0];
  assign o_wr_idx.pos = 1'b0;
  assign o_stall = int'(count) >= STALL_LEVEL;

  // Redirect: the named block stays, every younger block goes
  assign named_offset = i_redirect.ftq.entry - head_r[FTQ_ENTRY_W-1:0];
  assign named_live = ({1'b0, named_offset} < count) &&
      written_r[i_redirect.ftq.entry][i_redirect.ftq.pos];
  assign named_ptr = head_r + ftq_eptr_t'(named_offset);
  assign redirect_live = i_redirect.valid && named_live;
  assign wr_base = redirect_live ? named_ptr + ftq_eptr_t'(1) : wr_r;
  assign restart_count = wr_base - head_r;
  assign o_restart_ok = int'(restart_count) < FTQ_ENTRIES;

  assign p2_write = i_p2_pred[0].valid && !i_redirect.valid && !i_restart.valid;
  assign bad_write = i_restart.valid && i_restart.bad;

  // Pointer updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r    <= '0;
      fetch_r <= '0;
    end else begin
      if (i_restart.valid) begin
        wr_r    <= bad_write ? wr_base + ftq_eptr_t'(1) : wr_base;
        fetch_r <= wr_base + ftq_eptr_t'(1);
      end else if (redirect_live) begin
        wr_r    <= wr_base;
        fetch_r <= wr_base;
      end else begin
        if (p2_write) wr_r <= wr_r + ftq_eptr_t'(1);
        if (fetch_take) fetch_r <= fetch_next;
      end
    end
  end

  // Which blocks an entry holds, whether align reported their actual slots, and
  // whether a redirect truncated them. Position 1 goes with a redirect at position 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        written_r[e] <= '0;
        for (int p = 0; p < 2; p++) begin
          seen_r[e][p] <= 1'b0;
          cut_r[e][p]  <= 1'b0;
        end
      end
    end else begin
      // A report for a block a redirect has just dropped can still arrive in the
      // cycle its entry is written again, so the new block's clear wins
      for (int k = 0; k < 2; k++) begin
        if (i_align_actual[k].valid) begin
          seen_r[i_align_actual[k].ftq.entry][i_align_actual[k].ftq.pos] <= 1'b1;
        end
      end
      if (p2_write) begin
        for (int p = 0; p < 2; p++) begin
          seen_r[wr_r[FTQ_ENTRY_W-1:0]][p] <= 1'b0;
          cut_r[wr_r[FTQ_ENTRY_W-1:0]][p]  <= 1'b0;
        end
        written_r[wr_r[FTQ_ENTRY_W-1:0]] <= {i_p2_pred[1].valid, 1'b1};
      end
      if (bad_write) begin
        for (int p = 0; p < 2; p++) begin
          seen_r[wr_base[FTQ_ENTRY_W-1:0]][p] <= 1'b0;
          cut_r[wr_base[FTQ_ENTRY_W-1:0]][p]  <= 1'b0;
        end
        written_r[wr_base[FTQ_ENTRY_W-1:0]] <= 2'b01;
      end
      if (redirect_live) begin
        cut_r[i_redirect.ftq.entry][i_redirect.ftq.pos] <= 1'b1;
        if (!i_redirect.ftq.pos) written_r[i_redirect.ftq.entry][1] <= 1'b0;
      end
    end
  end

  // Where a block ends now: the truncation if any, else its prediction
  function automatic logic hist_exit_valid(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos])
      return cut_exec_r[idx.entry][idx.pos] && cut_taken_r[idx.entry][idx.pos];
    return blk_r[idx.entry][idx.pos].exit_valid;
  endfunction

  function automatic slot_t hist_exit_slot(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos]) return cut_slot_r[idx.entry][idx.pos];
    return blk_r[idx.entry][idx.pos].exit_slot;
  endfunction

  function automatic pc_t hist_exit_next(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos]) return cut_next_r[idx.entry][idx.pos];
    return blk_r[idx.entry][idx.pos].next;
  endfunction

  // Outcome of a redirected block: where it now ends and whether the named instruction ran
  logic cut_exec;
  logic cut_taken;
  pc_t  cut_next;

  always_comb begin
    cut_exec  = 1'b1;
    cut_taken = i_redirect.taken;
    cut_next  = i_redirect.target[PC_W-1:0];
    if (i_redirect.src != SRC_BE) begin
      cut_exec = !i_redirect.refetch;
    end else begin
      case (i_redirect.kind)
        RD_BRANCH: ;
        RD_TRAP: begin
          cut_exec = i_redirect.after;
          cut_taken = i_redirect.after && hist_exit_valid(i_redirect.ftq) &&
              (hist_exit_slot(i_redirect.ftq) == i_redirect.slot);
          cut_next = hist_exit_next(i_redirect.ftq);
        end
        default:   cut_taken = 1'b0;
      endcase
    end
  end

  // Block data is written per entry through decoded enables, so every array is a
  // bank of registers with constant write positions rather than an indexed memory.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < FTQ_ENTRIES; e++) begin
      for (int p = 0; p < 2; p++) begin
        if (p2_write && (wr_r[FTQ_ENTRY_W-1:0] == FTQ_ENTRY_W'(e))) begin
          blk_r[e][p] <= p2_blk[p];
        end
        if (bad_write && (p == 0) && (wr_base[FTQ_ENTRY_W-1:0] == FTQ_ENTRY_W'(e))) begin
          blk_r[e][p]       <= '0;
          blk_r[e][p].start <= i_restart.pc;
          blk_r[e][p].next  <= i_restart.pc;
        end
        if (redirect_live && (i_redirect.ftq.entry == FTQ_ENTRY_W'(e)) &&
            (i_redirect.ftq.pos == 1'(p))) begin
          cut_slot_r[e][p]  <= i_redirect.slot;
          cut_exec_r[e][p]  <= cut_exec;
          cut_taken_r[e][p] <= cut_taken;
          cut_next_r[e][p]  <= cut_next;
        end
      end
    end
  end

  // Late fields and actual slots. The placeholder of a faulting restart holds
  // zeros at position 0, as its flops did.
  always_comb begin
    late_write = p2_write || bad_write;
    late_entry = bad_write ? wr_base[FTQ_ENTRY_W-1:0] : wr_r[FTQ_ENTRY_W-1:0];
    late_mask  = bad_write ? 2'b01 : 2'b11;
    late_data  = '0;
    for (int p = 0; p < 2; p++) begin
      p2_blk[p].start      = i_p2_pred[p].start;
      p2_blk[p].nslots     = i_p2_pred[p].nslots;
      p2_blk[p].exit_valid = i_p2_pred[p].exit_valid;
      p2_blk[p].exit_slot  = i_p2_pred[p].exit_slot;
      p2_blk[p].next       = i_p2_pred[p].next;
      p2_blk[p].ras_op     = i_p2_pred[p].ras_op;
      p2_blk[p].types      = i_p2_pred[p].types;
      if (!bad_write) begin
        late_data[p].dir           = i_p2_pred[p].dir;
        late_data[p].btb_hit       = i_p2_pred[p].btb_hit;
        late_data[p].btb_way       = i_p2_pred[p].btb_way;
        late_data[p].ind_hit       = i_p2_pred[p].ind_hit;
        late_data[p].second_target = i_p2_pred[p].second_target;
        late_data[p].snap          = i_p2_pred[p].snap;
        late_data[p].alt           = i_p2_pred[p].alt;
      end
    end
    for (int k = 0; k < 2; k++) begin
      actual_seen[k] = seen_r[i_align_actual[k].ftq.entry][i_align_actual[k].ftq.pos];
    end
  end

  lk_ftq_store u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_late_write  (late_write),
      .i_late_entry  (late_entry),
      .i_late_mask   (late_mask),
      .i_late_data   (late_data),
      .i_actual      (i_align_actual),
      .i_actual_seen (actual_seen),
      .i_retire_entry(ahead_entry),
      .o_late        (late_rd),
      .o_actual      (actual_rd),
      .i_rec_entry   (i_redirect.ftq.entry),
      .o_rec         (rec_rd)
  );

  // Slot types as far as align knows them
  function automatic slot_type_e [SLOTS-1:0] merge_types(
      logic [SLOTS-1:0] known, slot_type_e [SLOTS-1:0] actual, slot_type_e [SLOTS-1:0] pred);
    slot_type_e [SLOTS-1:0] types;
    for (int i = 0; i < SLOTS; i++) types[i] = known[i] ? actual[i] : pred[i];
    return types;
  endfunction

  // History read port. The recovery file was read for the block of last cycle's
  // redirect, which is the block lk_hist names now.
  logic [SLOTS-1:0] rec_known;

  always_comb begin
    rec_known = seen_r[i_hist_rd_idx.entry][i_hist_rd_idx.pos] ? rec_rd[i_hist_rd_idx.pos].known :
        '0;
    o_hist_rd.start = blk_r[i_hist_rd_idx.entry][i_hist_rd_idx.pos].start;
    o_hist_rd.nslots = blk_r[i_hist_rd_idx.entry][i_hist_rd_idx.pos].nslots;
    o_hist_rd.types = merge_types(
      rec_known,
      rec_rd[i_hist_rd_idx.pos].types,
      blk_r[i_hist_rd_idx.entry][i_hist_rd_idx.pos].types
    );
    o_hist_rd.exit_valid = hist_exit_valid(i_hist_rd_idx);
    o_hist_rd.exit_slot = hist_exit_slot(i_hist_rd_idx);
    for (int i = 0; i < SLOTS; i++) begin
      o_hist_rd.cond[i] = is_cond(o_hist_rd.types[i]) && (SLOT_CNT_W'(i) < o_hist_rd.nslots);
    end
  end

  // Align read ports
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      o_align_rd[k].valid = written_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos] &&
          entry_before(to_ptr(head_r, i_align_rd_idx[k].entry), wr_r);
      o_align_rd[k].start = blk_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].start;
      o_align_rd[k].nslots = blk_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].nslots;
      o_align_rd[k].exit_valid = blk_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].exit_valid;
      o_align_rd[k].exit_slot = blk_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].exit_slot;
      o_align_rd[k].next = blk_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].next;
      o_align_rd[k].ras_op = blk_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].ras_op;
      o_align_rd[k].types = blk_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].types;
    end
  end

  // Retire: blocks up to the youngest retired one move out in order, two a cycle.
  // The entry of the last block moved stays until a younger block moves.
  assign retire_named.entry = to_ptr(head_r, i_retire_ftq.entry);
  assign retire_named.pos = i_retire_ftq.pos;

  assign retire_end = next_block(retire_named, written_r[i_retire_ftq.entry][1]);

  // A redirect at position 0 drops position 1, so a retire end there moves on
  // to the next entry, in the cycle of the redirect or later
  always_comb begin
    ret_end_nxt = ret_end_r;
    if (i_retire_valid && block_before(ret_end_r, retire_end)) ret_end_nxt = retire_end;
    if (redirect_live && !i_redirect.ftq.pos && ret_end_nxt.pos &&
        (ret_end_nxt.entry[FTQ_ENTRY_W-1:0] == i_redirect.ftq.entry)) begin
      ret_end_nxt.entry = ret_end_nxt.entry + ftq_eptr_t'(1);
      ret_end_nxt.pos   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ret_end_r <= '0;
    else ret_end_r <= ret_end_nxt;
  end

  always_comb begin
    move0 = ret_r;
    if (move0.pos && !written_r[move0.entry[FTQ_ENTRY_W-1:0]][1]) begin
      move0.entry = move0.entry + ftq_eptr_t'(1);
      move0.pos   = 1'b0;
    end
    move1 = next_block(move0, written_r[move0.entry[FTQ_ENTRY_W-1:0]][1]);
    move0_valid = block_before(move0, ret_end_r);
    move1_valid = move0_valid && block_before(move1, ret_end_r);
  end

  assign retire_take = move0_valid && i_retire_ready;

  always_comb begin
    ret_nxt = ret_r;
    if (retire_take) begin
      ret_nxt = move1_valid ? next_block(move1, written_r[move1.entry[FTQ_ENTRY_W-1:0]][1]) : move1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r  <= '0;
      head_r <= '0;
    end else begin
      ret_r <= ret_nxt;
      if (retire_take) head_r <= move1_valid ? move1.entry : move0.entry;
    end
  end

  // Rows read for the next cycle's moves: the entry of its first block and the
  // one after. A redirect at position 0 in this cycle drops position 1, so next
  // cycle's first block then lies in the following entry.
  always_comb begin
    ret_nxt_second = written_r[ret_nxt.entry[FTQ_ENTRY_W-1:0]][1] &&
        !(redirect_live && !i_redirect.ftq.pos &&
          (i_redirect.ftq.entry == ret_nxt.entry[FTQ_ENTRY_W-1:0]));
    ahead_entry = ret_nxt.entry[FTQ_ENTRY_W-1:0];
    if (ret_nxt.pos && !ret_nxt_second) ahead_entry = ahead_entry + FTQ_ENTRY_W'(1);
  end

  function automatic retire_block_t make_retire(ftq_bptr_t blk);
    retire_block_t out;
    ftq_idx_t      idx;
    ftq_late_t     late;
    ftq_actual_t   actual;
    idx.entry = blk.entry[FTQ_ENTRY_W-1:0];
    idx.pos = blk.pos;
    late = late_rd[idx.entry[0]][idx.pos];
    actual = actual_rd[idx.entry[0]][idx.pos];

    out.valid = 1'b1;
    out.ftq = idx;
    out.start = blk_r[idx.entry][idx.pos].start;
    out.pred_types = blk_r[idx.entry][idx.pos].types;
    out.pred_dir = late.dir;
    out.btb_hit = late.btb_hit;
    out.btb_way = late.btb_way;
    out.ind_hit = late.ind_hit;
    out.pred_second_target = late.second_target;
    out.snap = late.snap;
    out.alt = late.alt;
    out.pred_exit_valid = blk_r[idx.entry][idx.pos].exit_valid;
    out.pred_exit_slot = blk_r[idx.entry][idx.pos].exit_slot;
    out.pred_next = blk_r[idx.entry][idx.pos].next;
    out.known = seen_r[idx.entry][idx.pos] ? actual.known : '0;
    out.types = merge_types(out.known, actual.types, blk_r[idx.entry][idx.pos].types);
    out.offsets = actual.offsets;
    out.long_valid = seen_r[idx.entry][idx.pos] && actual.long_valid;
    out.long_target = actual.long_target;
    out.long_slot = actual.long_slot;

    // The alternate outcome happened: the named instruction at the alternate
    // slot ran and went the alternate way
    out.alt_hit = late.alt.valid && cut_r[idx.entry][idx.pos] && cut_exec_r[idx.entry][idx.pos] &&
        (cut_slot_r[idx.entry][idx.pos] == late.alt.slot) &&
        (cut_taken_r[idx.entry][idx.pos] == late.alt.taken);

    // Without an exit, nslots counts the slots whose instructions ran
    if (cut_r[idx.entry][idx.pos]) begin
      out.exit_valid = cut_exec_r[idx.entry][idx.pos];
      out.exit_slot = cut_slot_r[idx.entry][idx.pos];
      out.exit_taken = cut_exec_r[idx.entry][idx.pos] && cut_taken_r[idx.entry][idx.pos];
      out.next = cut_next_r[idx.entry][idx.pos];
      out.nslots     = cut_exec_r[idx.entry][idx.pos] ?
          SLOT_CNT_W'(cut_slot_r[idx.entry][idx.pos]) + SLOT_CNT_W'(1) :
          SLOT_CNT_W'(cut_slot_r[idx.entry][idx.pos]);
    end else begin
      out.exit_valid = blk_r[idx.entry][idx.pos].exit_valid;
      out.exit_slot  = blk_r[idx.entry][idx.pos].exit_slot;
      out.exit_taken = blk_r[idx.entry][idx.pos].exit_valid;
      out.next       = blk_r[idx.entry][idx.pos].next;
      out.nslots     = blk_r[idx.entry][idx.pos].nslots;
    end
    return out;
  endfunction

  always_comb begin
    o_retire[0] = '0;
    o_retire[1] = '0;
    if (move0_valid) o_retire[0] = make_retire(move0);
    if (move1_valid) o_retire[1] = make_retire(move1);
  end

  // Fetch: the restart block was already started from the restart itself
  assign fetch_next = fetch_r + ftq_eptr_t'(1);

  always_comb begin
    o_fetch_req.valid = entry_before(fetch_r, wr_r) && !i_redirect.valid && !i_restart.valid;
    o_fetch_req.entry = fetch_r[FTQ_ENTRY_W-1:0];
    o_fetch_req.blk_valid = written_r[fetch_r[FTQ_ENTRY_W-1:0]];
    for (int p = 0; p < 2; p++) o_fetch_req.start[p] = blk_r[fetch_r[FTQ_ENTRY_W-1:0]][p].start;
  end

  assign fetch_take = o_fetch_req.valid && i_fetch_ready;

  lk_ftq_probe u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_restart.valid || redirect_live),
      .i_hold       (i_redirect.valid || i_restart.valid),
      .i_flush_entry(wr_base + (i_restart.valid ? ftq_eptr_t'(2) : ftq_eptr_t'(1))),
      .i_wr         (wr_r),
      .i_fetch      (fetch_r),
      .i_fetch_take (fetch_take),
      .i_enable     (i_prefetch_enable),
      .o_blk_idx    (probe_idx),
      .i_blk        (blk_r[probe_idx.entry[FTQ_ENTRY_W-1:0]][probe_idx.pos]),
      .i_written    (written_r[probe_idx.entry[FTQ_ENTRY_W-1:0]]),
      .o_probe      (o_probe),
      .i_probe_ready(i_probe_ready)
  );

  // Fields the queue does not use: privilege, sfence operands, restart fault
  assign unused_inputs = ^{i_redirect.priv, i_redirect.sfence, i_redirect.after,
                           i_redirect.clear_slots, i_redirect.ras_op, i_redirect.target[XLEN-1:PC_W],
                           i_restart.bad_pc, i_restart.bad_cause, i_p2_pred[0].upd,
                           i_p2_pred[1].upd};

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count) <= FTQ_ENTRIES)
  else $error("lk_ftq: more than %0d entries in use", FTQ_ENTRIES);

  a_write_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_write |-> (int'(count) < FTQ_ENTRIES))
  else $error("lk_ftq: P2 write to an occupied entry");

  a_restart_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart.valid |-> o_restart_ok)
  else $error("lk_ftq: restart issued with no free entry");

  a_restart_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart.valid |-> (i_restart.ftq.entry == wr_base[FTQ_ENTRY_W-1:0]) && !i_restart.ftq.pos)
  else $error("lk_ftq: restart entry %0d is not the next free entry", i_restart.ftq.entry);

  a_retire_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> entry_before(
      retire_named.entry, wr_r
  ) && written_r[i_retire_ftq.entry][i_retire_ftq.pos])
  else
    $error(
        "lk_ftq: retire names block %0d.%0d beyond the write pointer",
        i_retire_ftq.entry,
        i_retire_ftq.pos
    );

  a_retire_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> (retire_end == ret_end_r) || block_before(
      ret_end_r, retire_end
  ))
  else $error("lk_ftq: retire names a block older than one already retired");

  a_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ret_r == ret_end_r) || block_before(
      ret_r, ret_end_r
  ))
  else $error("lk_ftq: retire pointer passed the youngest retired block");

  a_retire_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_end_r.entry == wr_r || entry_before(
      ret_end_r.entry, wr_r
  ) || ((ret_end_r.entry == wr_r + ftq_eptr_t'(1)) && !ret_end_r.pos) ||
      ((ret_end_r.entry == wr_r) && !ret_end_r.pos))
  else $error("lk_ftq: retire passed the write pointer");

  a_fetch_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fetch_r == wr_r) || (fetch_r == wr_r + ftq_eptr_t'(1)) || entry_before(
      fetch_r, wr_r
  ))
  else $error("lk_ftq: fetch pointer beyond the write pointer");

  a_head_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r == wr_r) || entry_before(
      head_r, wr_r
  ))
  else $error("lk_ftq: head pointer passed the write pointer");

  a_head_at_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ret_r.entry == head_r) || (ret_r.entry == head_r + ftq_eptr_t'(1)))
  else
    $error("lk_ftq: retire pointer %0d is not at or after the kept entry %0d", ret_r.entry, head_r);

  a_no_write_on_redirect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_p2_pred[0].valid && (i_redirect.valid || i_restart.valid)))
  else $error("lk_ftq: P2 write in a redirect or restart cycle");

  a_fetch_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fetch_req.valid && !i_fetch_ready && !i_redirect.valid && !i_restart.valid) |=>
      o_fetch_req.valid || i_redirect.valid || i_restart.valid)
  else $error("lk_ftq: fetch request withdrawn without a redirect");

  // Pairs: position 1 only with position 0, and the two moves are adjacent blocks
  a_p2_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2_pred[1].valid |-> i_p2_pred[0].valid)
  else $error("lk_ftq: P2 block 1 without block 0");

  for (genvar e = 0; e < FTQ_ENTRIES; e++) begin : g_pair_check
    a_pair_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) written_r[e][1] |-> written_r[e][0])
    else $error("lk_ftq: entry %0d holds position 1 without position 0", e);
  end

  a_fetch_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_req.valid |-> o_fetch_req.blk_valid[0])
  else $error("lk_ftq: fetch of entry %0d without position 0", o_fetch_req.entry);

  a_retire_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire[1].valid |->
      o_retire[0].valid && (move1 == next_block(
      move0, written_r[move0.entry[FTQ_ENTRY_W-1:0]][1]
  )))
  else $error("lk_ftq: second retired block does not follow the first");

  for (genvar k = 0; k < 2; k++) begin : g_block_check
    a_retire_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_retire[k].valid |-> written_r[o_retire[k].ftq.entry][o_retire[k].ftq.pos])
    else
      $error(
          "lk_ftq: retired block %0d.%0d was never written",
          o_retire[k].ftq.entry,
          o_retire[k].ftq.pos
      );

    a_actual_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_align_actual[k].valid |->
        written_r[i_align_actual[k].ftq.entry][i_align_actual[k].ftq.pos])
    else
      $error(
          "lk_ftq: actual slots for block %0d.%0d that the queue does not hold",
          i_align_actual[k].ftq.entry,
          i_align_actual[k].ftq.pos
      );
  end

  // Register-file read-ahead. The rows read in the last cycle hold the entries
  // that move now, and the recovery row the block that lk_hist names now.
  entry_t ahead_entry_r;
  logic   read_r;

  always_ff @(posedge i_clk) begin
    ahead_entry_r <= ahead_entry;
    read_r        <= i_rst_n;
  end

  a_ahead_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_r && move0_valid) |-> (move0.entry[FTQ_ENTRY_W-1:0] == ahead_entry_r))
  else
    $error(
        "lk_ftq: block %0d.%0d moves but entry %0d was read", move0.entry, move0.pos, ahead_entry_r
    );

  a_ahead_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_r && move1_valid) |->
      (move1.entry[FTQ_ENTRY_W-1:0] == ahead_entry_r) ||
      (move1.entry[FTQ_ENTRY_W-1:0] == ahead_entry_r + FTQ_ENTRY_W'(1)))
  else
    $error("lk_ftq: second block %0d.%0d moves outside the entries read", move1.entry, move1.pos);

  a_rec_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_redirect.valid
  ) |-> (i_hist_rd_idx == $past(
      i_redirect.ftq
  )))
  else
    $error(
        "lk_ftq: recovery read of %0d.%0d, but the redirect named %0d.%0d",
        i_hist_rd_idx.entry,
        i_hist_rd_idx.pos,
        $past(
            i_redirect.ftq.entry
        ),
        $past(
            i_redirect.ftq.pos
        )
    );

  // The same fields in flops, written as the queue held them before the register
  // files: whatever the files return must equal what was written for that block
  ftq_late_t                              shadow_late_r       [FTQ_ENTRIES][2];
  logic                                   shadow_seen_r       [FTQ_ENTRIES][2];
  logic       [SLOTS-1:0]                 shadow_known_r      [FTQ_ENTRIES][2];
  slot_type_e [SLOTS-1:0]                 shadow_types_r      [FTQ_ENTRIES][2];
  logic       [SLOTS-1:0][NEAR_OFF_W-1:0] shadow_offsets_r    [FTQ_ENTRIES][2];
  logic                                   shadow_long_valid_r [FTQ_ENTRIES][2];
  pc_t                                    shadow_long_target_r[FTQ_ENTRIES][2];
  slot_t                                  shadow_long_slot_r  [FTQ_ENTRIES][2];
  logic       [      1:0]                 shadow_retire_ok;
  logic                                   shadow_rec_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        for (int p = 0; p < 2; p++) begin
          shadow_seen_r[e][p]  <= 1'b0;
          shadow_known_r[e][p] <= '0;
        end
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (i_align_actual[k].valid) begin
          automatic entry_t e = i_align_actual[k].ftq.entry;
          automatic logic   p = i_align_actual[k].ftq.pos;
          shadow_seen_r[e][p]  <= 1'b1;
          shadow_known_r[e][p] <= shadow_known_r[e][p] | i_align_actual[k].known;
          for (int i = 0; i < SLOTS; i++) begin
            if (i_align_actual[k].known[i]) begin
              shadow_types_r[e][p][i]   <= i_align_actual[k].types[i];
              shadow_offsets_r[e][p][i] <= i_align_actual[k].offsets[i];
            end
          end
          shadow_long_valid_r[e][p]  <= i_align_actual[k].long_valid;
          shadow_long_target_r[e][p] <= i_align_actual[k].long_target;
          shadow_long_slot_r[e][p]   <= i_align_actual[k].long_slot;
        end
      end
      if (p2_write) begin
        for (int p = 0; p < 2; p++) begin
          shadow_late_r[wr_r[FTQ_ENTRY_W-1:0]][p]  <= late_data[p];
          shadow_seen_r[wr_r[FTQ_ENTRY_W-1:0]][p]  <= 1'b0;
          shadow_known_r[wr_r[FTQ_ENTRY_W-1:0]][p] <= '0;
        end
      end
      if (bad_write) begin
        shadow_late_r[wr_base[FTQ_ENTRY_W-1:0]][0] <= '0;
        for (int p = 0; p < 2; p++) begin
          shadow_seen_r[wr_base[FTQ_ENTRY_W-1:0]][p]  <= 1'b0;
          shadow_known_r[wr_base[FTQ_ENTRY_W-1:0]][p] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      automatic entry_t e = o_retire[k].ftq.entry;
      automatic logic p = o_retire[k].ftq.pos;
      automatic ftq_late_t late = shadow_late_r[e][p];
      automatic logic [SLOTS-1:0] known = shadow_seen_r[e][p] ? shadow_known_r[e][p] : '0;
      automatic logic long_valid = shadow_seen_r[e][p] && shadow_long_valid_r[e][p];
      shadow_retire_ok[k] = (o_retire[k].pred_dir === late.dir) &&
          (o_retire[k].btb_hit === late.btb_hit) && (o_retire[k].btb_way === late.btb_way) &&
          (o_retire[k].ind_hit === late.ind_hit) &&
          (o_retire[k].pred_second_target === late.second_target) &&
          (o_retire[k].snap === late.snap) && (o_retire[k].alt === late.alt) &&
          (o_retire[k].known === known) && (o_retire[k].long_valid === long_valid);
      if (long_valid) begin
        shadow_retire_ok[k] &= (o_retire[k].long_target === shadow_long_target_r[e][p]) &&
            (o_retire[k].long_slot === shadow_long_slot_r[e][p]);
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (known[i]) begin
          shadow_retire_ok[k] &= (o_retire[k].types[i] === shadow_types_r[e][p][i]) &&
              (o_retire[k].offsets[i] === shadow_offsets_r[e][p][i]);
        end else begin
          shadow_retire_ok[k] &= (o_retire[k].types[i] === o_retire[k].pred_types[i]);
        end
      end
    end
  end

  always_comb begin
    automatic entry_t e = i_hist_rd_idx.entry;
    automatic logic   p = i_hist_rd_idx.pos;
    shadow_rec_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      shadow_rec_ok &= o_hist_rd.types[i] === ((shadow_seen_r[e][p] && shadow_known_r[e][p][i]) ?
          shadow_types_r[e][p][i] : blk_r[e][p].types[i]);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_read_check
    a_retire_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (read_r && o_retire[k].valid) |-> shadow_retire_ok[k])
    else
      $error(
          "lk_ftq: retire fields of block %0d.%0d differ from those written",
          o_retire[k].ftq.entry,
          o_retire[k].ftq.pos
      );
  end

  a_rec_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_r && (i_hist_rd_idx == $past(
      i_redirect.ftq
  ))) |-> shadow_rec_ok)
  else
    $error(
        "lk_ftq: recovery types of block %0d.%0d differ from those written",
        i_hist_rd_idx.entry,
        i_hist_rd_idx.pos
    );
`endif

endmodule
