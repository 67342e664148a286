// Fetch target queue: 32 entries, each holding the pair of blocks that P2 wrote
// in one cycle. Pointers mark the oldest kept entry, the next block to retire,
// the next entry to fetch, the prefetch position and the next free entry. A
// redirect truncates the named block, frees every younger entry and gives the
// restart block the next one. Retired blocks leave in order into the update queue.
module lk_ftq
  import lk_pkg::*;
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


  typedef logic [FTQ_ENTRY_W:0] eptr_t;

  typedef struct packed {
    eptr_t entry;
    logic  pos;
  } bptr_t;

  localparam int STALL_LEVEL = FTQ_ENTRIES - 3;
  localparam int PROBE_CNT_W = 3;

  // Per-block state
  pred_block_t                                   pred_r            [FTQ_ENTRIES] [2];
  logic        [            1:0]                 written_r         [FTQ_ENTRIES];
  logic        [      SLOTS-1:0]                 known_r           [FTQ_ENTRIES] [2];
  slot_type_e  [      SLOTS-1:0]                 act_types_r       [FTQ_ENTRIES] [2];
  logic        [      SLOTS-1:0][NEAR_OFF_W-1:0] act_offsets_r     [FTQ_ENTRIES] [2];
  logic                                          long_valid_r      [FTQ_ENTRIES] [2];
  pc_t                                           long_target_r     [FTQ_ENTRIES] [2];
  slot_t                                         long_slot_r       [FTQ_ENTRIES] [2];
  logic                                          cut_r             [FTQ_ENTRIES] [2];
  logic                                          cut_exec_r        [FTQ_ENTRIES] [2];
  logic                                          cut_taken_r       [FTQ_ENTRIES] [2];
  slot_t                                         cut_slot_r        [FTQ_ENTRIES] [2];
  pc_t                                           cut_next_r        [FTQ_ENTRIES] [2];
  logic        [PROBE_CNT_W-1:0]                 probed_r          [FTQ_ENTRIES];

  // Pointers
  eptr_t                                         head_r;
  eptr_t                                         wr_r;
  eptr_t                                         fetch_r;
  bptr_t                                         ret_r;
  bptr_t                                         ret_end_r;
  bptr_t                                         probe_r;
  logic                                          probe_second_r;
  logic        [PROBE_CNT_W-1:0]                 ahead_r;
  logic                                          last_line_valid_r;
  line_t                                         last_line_r;

  // Occupancy
  logic        [  FTQ_ENTRY_W:0]                 count;
  logic        [FTQ_ENTRY_W-1:0]                 named_offset;
  logic                                          named_live;
  eptr_t                                         named_ptr;
  eptr_t                                         wr_base;
  eptr_t                                         restart_count;
  logic                                          redirect_live;
  logic                                          p2_write;
  logic                                          bad_write;

  // Retire
  bptr_t                                         retire_named;
  bptr_t                                         retire_end;
  bptr_t                                         move0;
  bptr_t                                         move1;
  logic                                          move0_valid;
  logic                                          move1_valid;

  // Fetch and prefetch
  logic                                          fetch_take;
  eptr_t                                         fetch_next;
  pc_t                                           probe_start;
  logic                                          probe_exit_valid;
  slot_t                                         probe_exit_slot;
  logic        [ SLOT_CNT_W-1:0]                 probe_nslots;
  logic                                          unused_inputs;
  logic                                          probe_live;
  logic        [            5:0]                 probe_end;
  line_t                                         probe_line;
  logic                                          probe_cross;
  logic                                          probe_skip;
  logic                                          probe_step;
  logic                                          probe_sent;
  bptr_t                                         probe_next;

  function automatic logic entry_before(eptr_t a, eptr_t b);
    eptr_t diff;
    diff = b - a;
    return (diff != '0) && (int'(diff) <= FTQ_ENTRIES);
  endfunction

  function automatic logic block_before(bptr_t a, bptr_t b);
    logic [FTQ_ENTRY_W+1:0] diff;
    diff = {b.entry, b.pos} - {a.entry, a.pos};
    return (diff != '0) && (int'(diff) <= FTQ_BLOCKS);
  endfunction

  function automatic eptr_t to_ptr(eptr_t head, logic [FTQ_ENTRY_W-1:0] entry);
    logic [FTQ_ENTRY_W-1:0] offset;
    offset = entry - head[FTQ_ENTRY_W-1:0];
    return head + eptr_t'(offset);
  endfunction

  // Pointer of a named block and the block after it
  function automatic bptr_t next_block(bptr_t blk, logic has_second);
    bptr_t next;
    if (!blk.pos && has_second) begin
      next.entry = blk.entry;
      next.pos   = 1'b1;
    end else begin
      next.entry = blk.entry + eptr_t'(1);
      next.pos   = 1'b0;
    end
    return next;
  endfunction

  assign count = wr_r - head_r;
  assign o_wr_idx.entry = wr_r[FTQ_ENTRY_W-1:0];
  assign o_wr_idx.pos = 1'b0;
  assign o_stall = int'(count) >= STALL_LEVEL;

  // Redirect: the named block stays, every younger block goes
  assign named_offset = i_redirect.ftq.entry - head_r[FTQ_ENTRY_W-1:0];
  assign named_live = ({1'b0, named_offset} < count) &&
      written_r[i_redirect.ftq.entry][i_redirect.ftq.pos];
  assign named_ptr = head_r + eptr_t'(named_offset);
  assign redirect_live = i_redirect.valid && named_live;
  assign wr_base = redirect_live ? named_ptr + eptr_t'(1) : wr_r;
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
        wr_r    <= bad_write ? wr_base + eptr_t'(1) : wr_base;
        fetch_r <= wr_base + eptr_t'(1);
      end else if (redirect_live) begin
        wr_r    <= wr_base;
        fetch_r <= wr_base;
      end else begin
        if (p2_write) wr_r <= wr_r + eptr_t'(1);
        if (fetch_take) fetch_r <= fetch_next;
      end
    end
  end

  // Block state: P2 write, placeholder of a faulting restart, align's actual
  // slots, and the truncation of a redirected block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        written_r[e] <= '0;
        for (int p = 0; p < 2; p++) begin
          known_r[e][p] <= '0;
          cut_r[e][p]   <= 1'b0;
        end
      end
    end else begin
      if (p2_write) begin
        for (int p = 0; p < 2; p++) begin
          known_r[wr_r[FTQ_ENTRY_W-1:0]][p] <= '0;
          cut_r[wr_r[FTQ_ENTRY_W-1:0]][p]   <= 1'b0;
        end
        written_r[wr_r[FTQ_ENTRY_W-1:0]] <= {i_p2_pred[1].valid, 1'b1};
      end
      if (bad_write) begin
        for (int p = 0; p < 2; p++) begin
          known_r[wr_base[FTQ_ENTRY_W-1:0]][p] <= '0;
          cut_r[wr_base[FTQ_ENTRY_W-1:0]][p]   <= 1'b0;
        end
        written_r[wr_base[FTQ_ENTRY_W-1:0]] <= 2'b01;
      end
      for (int k = 0; k < 2; k++) begin
        if (i_align_actual[k].valid) begin
          known_r[i_align_actual[k].ftq.entry][i_align_actual[k].ftq.pos] <=
              known_r[i_align_actual[k].ftq.entry][i_align_actual[k].ftq.pos] |
              i_align_actual[k].known;
        end
      end
      if (redirect_live) begin
        cut_r[i_redirect.ftq.entry][i_redirect.ftq.pos] <= 1'b1;
        if (!i_redirect.ftq.pos) written_r[i_redirect.ftq.entry][1] <= 1'b0;
      end
    end
  end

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
          pred_r[e][p] <= i_p2_pred[p];
        end
        if (bad_write && (p == 0) && (wr_base[FTQ_ENTRY_W-1:0] == FTQ_ENTRY_W'(e))) begin
          pred_r[e][p]       <= '0;
          pred_r[e][p].valid <= 1'b1;
          pred_r[e][p].start <= i_restart.pc;
          pred_r[e][p].next  <= i_restart.pc;
        end
        for (int k = 0; k < 2; k++) begin
          if (i_align_actual[k].valid && (i_align_actual[k].ftq.entry == FTQ_ENTRY_W'(e)) &&
              (i_align_actual[k].ftq.pos == 1'(p))) begin
            for (int i = 0; i < SLOTS; i++) begin
              if (i_align_actual[k].known[i]) begin
                act_types_r[e][p][i]   <= i_align_actual[k].types[i];
                act_offsets_r[e][p][i] <= i_align_actual[k].offsets[i];
              end
            end
            long_valid_r[e][p]  <= i_align_actual[k].long_valid;
            long_target_r[e][p] <= i_align_actual[k].long_target;
            long_slot_r[e][p]   <= i_align_actual[k].long_slot;
          end
        end

        // Truncation: where the block now ends and whether the named instruction ran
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

  // Lines probed per entry. Counts of squashed entries are cleared with them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) probed_r[e] <= '0;
    end else if (redirect_live || i_restart.valid) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) probed_r[e] <= '0;
    end else begin
      if (fetch_take) probed_r[fetch_r[FTQ_ENTRY_W-1:0]] <= '0;
      if (probe_sent) begin
        probed_r[probe_r.entry[FTQ_ENTRY_W-1:0]] <= probed_r[probe_r.entry[FTQ_ENTRY_W-1:0]] +
            PROBE_CNT_W'(1);
      end
    end
  end

  // Where a block ends now: the truncation if any, else its prediction
  function automatic logic hist_exit_valid(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos])
      return cut_exec_r[idx.entry][idx.pos] && cut_taken_r[idx.entry][idx.pos];
    return pred_r[idx.entry][idx.pos].exit_valid;
  endfunction

  function automatic slot_t hist_exit_slot(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos]) return cut_slot_r[idx.entry][idx.pos];
    return pred_r[idx.entry][idx.pos].exit_slot;
  endfunction

  function automatic pc_t hist_exit_next(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos]) return cut_next_r[idx.entry][idx.pos];
    return pred_r[idx.entry][idx.pos].next;
  endfunction

  function automatic slot_type_e [SLOTS-1:0] actual_types(ftq_idx_t idx);
    slot_type_e [SLOTS-1:0] types;
    for (int i = 0; i < SLOTS; i++) begin
      types[i] = known_r[idx.entry][idx.pos][i] ? act_types_r[idx.entry][idx.pos][i] :
          pred_r[idx.entry][idx.pos].types[i];
    end
    return types;
  endfunction

  // History read port
  always_comb begin
    o_hist_rd.start      = pred_r[i_hist_rd_idx.entry][i_hist_rd_idx.pos].start;
    o_hist_rd.nslots     = pred_r[i_hist_rd_idx.entry][i_hist_rd_idx.pos].nslots;
    o_hist_rd.types      = actual_types(i_hist_rd_idx);
    o_hist_rd.exit_valid = hist_exit_valid(i_hist_rd_idx);
    o_hist_rd.exit_slot  = hist_exit_slot(i_hist_rd_idx);
    for (int i = 0; i < SLOTS; i++) begin
      o_hist_rd.cond[i] = is_cond(o_hist_rd.types[i]) && (SLOT_CNT_W'(i) < o_hist_rd.nslots);
    end
  end

  // Align read ports
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      o_align_rd[k].valid = written_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos] &&
          entry_before(to_ptr(head_r, i_align_rd_idx[k].entry), wr_r);
      o_align_rd[k].start = pred_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].start;
      o_align_rd[k].nslots = pred_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].nslots;
      o_align_rd[k].exit_valid = pred_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].exit_valid;
      o_align_rd[k].exit_slot = pred_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].exit_slot;
      o_align_rd[k].next = pred_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].next;
      o_align_rd[k].ras_op = pred_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].ras_op;
      o_align_rd[k].types = pred_r[i_align_rd_idx[k].entry][i_align_rd_idx[k].pos].types;
    end
  end

  // Retire: blocks up to the youngest retired one move out in order, two a cycle.
  // The entry of the last block moved stays until a younger block moves.
  assign retire_named.entry = to_ptr(head_r, i_retire_ftq.entry);
  assign retire_named.pos = i_retire_ftq.pos;

  assign retire_end = next_block(retire_named, written_r[i_retire_ftq.entry][1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ret_end_r <= '0;
    else if (i_retire_valid && block_before(ret_end_r, retire_end)) ret_end_r <= retire_end;
  end

  always_comb begin
    move0 = ret_r;
    if (move0.pos && !written_r[move0.entry[FTQ_ENTRY_W-1:0]][1]) begin
      move0.entry = move0.entry + eptr_t'(1);
      move0.pos   = 1'b0;
    end
    move1 = next_block(move0, written_r[move0.entry[FTQ_ENTRY_W-1:0]][1]);
    move0_valid = block_before(move0, ret_end_r);
    move1_valid = move0_valid && block_before(move1, ret_end_r);
  end

  function automatic retire_block_t make_retire(bptr_t blk);
    retire_block_t out;
    ftq_idx_t idx;
    idx.entry = blk.entry[FTQ_ENTRY_W-1:0];
    idx.pos = blk.pos;
    out.valid = 1'b1;
    out.ftq = idx;
    out.start = pred_r[idx.entry][idx.pos].start;
    out.pred_types = pred_r[idx.entry][idx.pos].types;
    out.pred_dir = pred_r[idx.entry][idx.pos].dir;
    out.btb_hit = pred_r[idx.entry][idx.pos].btb_hit;
    out.btb_way = pred_r[idx.entry][idx.pos].btb_way;
    out.ind_hit = pred_r[idx.entry][idx.pos].ind_hit;
    out.snap = pred_r[idx.entry][idx.pos].snap;
    out.pred_exit_valid = pred_r[idx.entry][idx.pos].exit_valid;
    out.pred_exit_slot = pred_r[idx.entry][idx.pos].exit_slot;
    out.pred_next = pred_r[idx.entry][idx.pos].next;
    out.known = known_r[idx.entry][idx.pos];
    out.types = actual_types(idx);
    out.offsets = act_offsets_r[idx.entry][idx.pos];
    out.long_valid = long_valid_r[idx.entry][idx.pos];
    out.long_target = long_target_r[idx.entry][idx.pos];
    out.long_slot = long_slot_r[idx.entry][idx.pos];
    out.pred_second_target = pred_r[idx.entry][idx.pos].second_target;
    out.alt = pred_r[idx.entry][idx.pos].alt;
    out.alt_hit = 1'b0;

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
      out.exit_valid = pred_r[idx.entry][idx.pos].exit_valid;
      out.exit_slot  = pred_r[idx.entry][idx.pos].exit_slot;
      out.exit_taken = pred_r[idx.entry][idx.pos].exit_valid;
      out.next       = pred_r[idx.entry][idx.pos].next;
      out.nslots     = pred_r[idx.entry][idx.pos].nslots;
    end
    return out;
  endfunction

  always_comb begin
    o_retire[0] = '0;
    o_retire[1] = '0;
    if (move0_valid) o_retire[0] = make_retire(move0);
    if (move1_valid) o_retire[1] = make_retire(move1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r  <= '0;
      head_r <= '0;
    end else if (move0_valid && i_retire_ready) begin
      if (move1_valid) begin
        ret_r  <= next_block(move1, written_r[move1.entry[FTQ_ENTRY_W-1:0]][1]);
        head_r <= move1.entry;
      end else begin
        ret_r  <= move1;
        head_r <= move0.entry;
      end
    end
  end

  // Fetch: the restart block was already started from the restart itself
  assign fetch_next = fetch_r + eptr_t'(1);

  always_comb begin
    o_fetch_req.valid = entry_before(fetch_r, wr_r) && !i_redirect.valid && !i_restart.valid;
    o_fetch_req.entry = fetch_r[FTQ_ENTRY_W-1:0];
    o_fetch_req.blk_valid = written_r[fetch_r[FTQ_ENTRY_W-1:0]];
    for (int p = 0; p < 2; p++) o_fetch_req.start[p] = pred_r[fetch_r[FTQ_ENTRY_W-1:0]][p].start;
  end

  assign fetch_take = o_fetch_req.valid && i_fetch_ready;

  // Prefetch: each line of the blocks after the one being fetched, once, and no
  // more than IC_PROBE_AHEAD lines beyond it. Nothing is probed in a fetch cycle.
  always_comb begin
    probe_start = pred_r[probe_r.entry[FTQ_ENTRY_W-1:0]][probe_r.pos].start;
    probe_exit_valid = pred_r[probe_r.entry[FTQ_ENTRY_W-1:0]][probe_r.pos].exit_valid;
    probe_exit_slot = pred_r[probe_r.entry[FTQ_ENTRY_W-1:0]][probe_r.pos].exit_slot;
    probe_nslots = pred_r[probe_r.entry[FTQ_ENTRY_W-1:0]][probe_r.pos].nslots;
    probe_live = entry_before(probe_r.entry, wr_r) && entry_before(fetch_r, probe_r.entry) &&
        written_r[probe_r.entry[FTQ_ENTRY_W-1:0]][probe_r.pos] && !i_redirect.valid &&
        !i_restart.valid && !fetch_take && i_prefetch_enable;
    probe_end   = {1'b0, probe_start[LINE_OFF_W-1:1]} +
        (probe_exit_valid ? 6'(probe_exit_slot) : 6'(probe_nslots) - 6'd1);
    probe_cross = probe_end[LINE_OFF_W-1];
    probe_line = probe_start[PC_W-1:LINE_OFF_W] + line_t'(probe_second_r);
    probe_skip = last_line_valid_r && (probe_line == last_line_r);
    o_probe.valid = probe_live && !probe_skip && (int'(ahead_r) < IC_PROBE_AHEAD);
    o_probe.line = probe_line;
    probe_sent = o_probe.valid && i_probe_ready;
    probe_step = probe_sent || (probe_live && probe_skip);
    probe_next = next_block(probe_r, written_r[probe_r.entry[FTQ_ENTRY_W-1:0]][1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r.entry     <= eptr_t'(1);
      probe_r.pos       <= 1'b0;
      probe_second_r    <= 1'b0;
      ahead_r           <= '0;
      last_line_valid_r <= 1'b0;
      last_line_r       <= '0;
    end else if (i_restart.valid || redirect_live) begin
      probe_r.entry     <= i_restart.valid ? wr_base + eptr_t'(2) : wr_base + eptr_t'(1);
      probe_r.pos       <= 1'b0;
      probe_second_r    <= 1'b0;
      ahead_r           <= '0;
      last_line_valid_r <= 1'b0;
    end else if (fetch_take) begin
      ahead_r <= ahead_r - probed_r[fetch_next[FTQ_ENTRY_W-1:0]];
      if (!entry_before(fetch_next, probe_r.entry)) begin
        probe_r.entry  <= fetch_next + eptr_t'(1);
        probe_r.pos    <= 1'b0;
        probe_second_r <= 1'b0;
      end
    end else begin
      if (probe_sent) begin
        ahead_r           <= ahead_r + PROBE_CNT_W'(1);
        last_line_valid_r <= 1'b1;
        last_line_r       <= probe_line;
      end
      if (probe_step) begin
        if (!probe_second_r && probe_cross) begin
          probe_second_r <= 1'b1;
        end else begin
          probe_second_r <= 1'b0;
          probe_r        <= probe_next;
        end
      end else if (!probe_live && entry_before(
              probe_r.entry, wr_r
          ) && !written_r[probe_r.entry[FTQ_ENTRY_W-1:0]][probe_r.pos]) begin
        probe_r <= probe_next;
      end
    end
  end

  // Fields the queue does not use: privilege, sfence operands, restart fault
  assign unused_inputs = ^{i_redirect.priv, i_redirect.sfence, i_redirect.after,
                           i_redirect.clear_slots, i_redirect.ras_op, i_redirect.target[XLEN-1:PC_W],
                           i_restart.bad_pc, i_restart.bad_cause, probe_start[0]};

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
  ) || ((ret_end_r.entry == wr_r + eptr_t'(1)) && !ret_end_r.pos) ||
      ((ret_end_r.entry == wr_r) && !ret_end_r.pos))
  else $error("lk_ftq: retire passed the write pointer");

  a_fetch_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fetch_r == wr_r) || (fetch_r == wr_r + eptr_t'(1)) || entry_before(
      fetch_r, wr_r
  ))
  else $error("lk_ftq: fetch pointer beyond the write pointer");

  a_head_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r == wr_r) || entry_before(
      head_r, wr_r
  ))
  else $error("lk_ftq: head pointer passed the write pointer");

  a_no_write_on_redirect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_p2_pred[0].valid && (i_redirect.valid || i_restart.valid)))
  else $error("lk_ftq: P2 write in a redirect or restart cycle");

  a_probe_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ahead_r) <= IC_PROBE_AHEAD)
  else $error("lk_ftq: prefetch ran more than %0d lines ahead", IC_PROBE_AHEAD);

  a_fetch_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fetch_req.valid && !i_fetch_ready && !i_redirect.valid && !i_restart.valid) |=>
      o_fetch_req.valid || i_redirect.valid || i_restart.valid)
  else $error("lk_ftq: fetch request withdrawn without a redirect");
`endif

endmodule
