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

  // Reset register
  logic rst_n_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // The restart handshake and the store reads are enabled by open_r, which is low in exactly
  // the cycles in which rst_n_r is low. The store reads every cycle out of reset.
  logic open_r;
  logic restart_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else open_r <= 1'b1;
  end

  assign o_restart_ok = open_r && restart_ok;

  typedef logic [FTQ_ENTRY_W-1:0] entry_t;

  // Per-block state
  ftq_blk_t                         blk_r         [FTQ_ENTRIES] [2];
  logic        [          1:0]      written_r     [FTQ_ENTRIES];
  logic                             seen_r        [FTQ_ENTRIES] [2];
  logic                             cut_r         [FTQ_ENTRIES] [2];
  logic                             cut_exec_r    [FTQ_ENTRIES] [2];
  logic                             cut_taken_r   [FTQ_ENTRIES] [2];
  slot_t                            cut_slot_r    [FTQ_ENTRIES] [2];
  pc_t                              cut_next_r    [FTQ_ENTRIES] [2];

  // Pointers
  ftq_eptr_t                        head_r;
  ftq_eptr_t                        wr_r;
  ftq_eptr_t                        fetch_r;
  ftq_bptr_t                        ret_r;
  ftq_bptr_t                        ret_end_r;

  // Occupancy
  logic        [FTQ_ENTRY_W:0]      count;
  ftq_eptr_t                        wr_base;
  logic                             redirect_live;
  logic                             p2_write;
  logic                             bad_write;

  // Retire
  ftq_bptr_t                        move0;
  ftq_bptr_t                        move1;
  logic                             move0_valid;
  logic                             move1_valid;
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
  ftq_idx_t                         hist_rd_idx_r;

  // Fetch and prefetch
  logic                             fetch_take;
  logic                             fetch_second;
  logic                             fetch_skip;
  ftq_eptr_t                        probe_from;
  ftq_bptr_t                        probe_idx;
  logic                             unused_inputs;
  logic                             unused_views;

  // head_r, ret_r and ret_end_r are registers of lk_ftq_retire, wr_r and
  // fetch_r of lk_ftq_ptr, and the cut fields of lk_ftq_redirect. They keep
  // their names here for the testbenches and the bound property checker.
  lk_ftq_ptr u_ptr (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_p2_valid      (i_p2_pred[0].valid),
      .i_redirect_valid(i_redirect.valid),
      .i_named_entry   (i_redirect.ftq.entry),
      .i_named_written (written_r[i_redirect.ftq.entry][i_redirect.ftq.pos]),
      .i_restart_valid (i_restart.valid),
      .i_restart_bad   (i_restart.bad),
      .i_p2_second     (i_p2_pred[1].valid),
      .i_head          (head_r),
      .i_fetch_take    (fetch_take),
      .o_wr            (wr_r),
      .o_fetch         (fetch_r),
      .o_fetch_second  (fetch_second),
      .o_fetch_skip    (fetch_skip),
      .o_count         (count),
      .o_redirect_live (redirect_live),
      .o_wr_base       (wr_base),
      .o_p2_write      (p2_write),
      .o_bad_write     (bad_write),
      .o_wr_idx        (o_wr_idx),
      .o_stall         (o_stall),
      .o_restart_ok    (restart_ok)
  );

  // Which blocks an entry holds and whether align reported their actual slots.
  // Position 1 goes with a redirect at position 0.
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        written_r[e] <= '0;
        for (int p = 0; p < 2; p++) seen_r[e][p] <= 1'b0;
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
        for (int p = 0; p < 2; p++) seen_r[wr_r[FTQ_ENTRY_W-1:0]][p] <= 1'b0;
        written_r[wr_r[FTQ_ENTRY_W-1:0]] <= {i_p2_pred[1].valid, 1'b1};
      end
      if (bad_write) begin
        for (int p = 0; p < 2; p++) seen_r[wr_base[FTQ_ENTRY_W-1:0]][p] <= 1'b0;
        written_r[wr_base[FTQ_ENTRY_W-1:0]] <= 2'b01;
      end
      if (redirect_live && !i_redirect.ftq.pos) written_r[i_redirect.ftq.entry][1] <= 1'b0;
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
      end
    end
  end

  // lk_hist reads the block of last cycle's redirect, so the index is taken here from that
  // redirect rather than from lk_hist. The read then starts at a register of this unit.
  always_ff @(posedge i_clk) begin
    hist_rd_idx_r <= i_redirect.ftq;
  end

  lk_ftq_redirect u_redirect (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_p2_write     (p2_write),
      .i_wr_entry     (wr_r[FTQ_ENTRY_W-1:0]),
      .i_bad_write    (bad_write),
      .i_bad_entry    (wr_base[FTQ_ENTRY_W-1:0]),
      .i_redirect     (i_redirect),
      .i_redirect_live(redirect_live),
      .i_blk          (blk_r),
      .i_seen         (seen_r),
      .i_hist_rd_idx  (hist_rd_idx_r),
      .o_hist_rd      (o_hist_rd),
      .i_rec          (rec_rd),
      .o_cut          (cut_r),
      .o_cut_exec     (cut_exec_r),
      .o_cut_taken    (cut_taken_r),
      .o_cut_slot     (cut_slot_r),
      .o_cut_next     (cut_next_r)
  );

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
      .i_rst_n       (rst_n_r),
      .i_read_en     (open_r),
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

  lk_ftq_retire u_retire (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_retire_valid (i_retire_valid),
      .i_retire_ftq   (i_retire_ftq),
      .i_retire_ready (i_retire_ready),
      .o_retire       (o_retire),
      .i_redirect_live(redirect_live),
      .i_redirect_ftq (i_redirect.ftq),
      .i_wr           (wr_r),
      .i_blk          (blk_r),
      .i_written      (written_r),
      .i_seen         (seen_r),
      .i_cut          (cut_r),
      .i_cut_exec     (cut_exec_r),
      .i_cut_taken    (cut_taken_r),
      .i_cut_slot     (cut_slot_r),
      .i_cut_next     (cut_next_r),
      .i_late         (late_rd),
      .i_actual       (actual_rd),
      .o_ahead_entry  (ahead_entry),
      .o_head         (head_r),
      .o_ret          (ret_r),
      .o_ret_end      (ret_end_r),
      .o_move0        (move0),
      .o_move1        (move1),
      .o_move0_valid  (move0_valid),
      .o_move1_valid  (move1_valid)
  );

  // Fetch. On a restart entry only the second block is left, and it goes alone.
  always_comb begin
    o_fetch_req.valid = entry_before(fetch_r, wr_r) && !i_redirect.valid && !i_restart.valid;
    o_fetch_req.entry = fetch_r[FTQ_ENTRY_W-1:0];
    o_fetch_req.blk_valid = written_r[fetch_r[FTQ_ENTRY_W-1:0]];
    for (int p = 0; p < 2; p++) o_fetch_req.start[p] = blk_r[fetch_r[FTQ_ENTRY_W-1:0]][p].start;
    o_fetch_req.first_pos = fetch_second;
    if (fetch_second) begin
      o_fetch_req.blk_valid = 2'b01;
      o_fetch_req.start[0]  = blk_r[fetch_r[FTQ_ENTRY_W-1:0]][1].start;
    end
  end

  assign fetch_take = o_fetch_req.valid && i_fetch_ready;

  // Prefetch starts after the entry fetch waits on
  assign probe_from = wr_base + ((i_restart.valid && i_restart.bad) ? ftq_eptr_t'(2) : ftq_eptr_t'(1));

  lk_ftq_probe u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_flush      (i_restart.valid || redirect_live),
      .i_hold       (i_redirect.valid || i_restart.valid),
      .i_flush_entry(probe_from),
      .i_wr         (wr_r),
      .i_fetch      (fetch_r),
      .i_fetch_take (fetch_take || fetch_skip),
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

  // Pointers that only the testbenches and the bound property checker read
  assign unused_views = ^{ret_r, ret_end_r, count};

`ifndef SYNTHESIS
  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  a_restart_entry :
  assert property (@(posedge i_clk) disable iff (checks_off)
      i_restart.valid |-> (i_restart.ftq.entry == wr_base[FTQ_ENTRY_W-1:0]) && !i_restart.ftq.pos)
  else $error("lk_ftq: restart entry %0d is not the next free entry", i_restart.ftq.entry);

  a_no_write_on_redirect :
  assert property (@(posedge i_clk) disable iff (checks_off)
      !(i_p2_pred[0].valid && (i_redirect.valid || i_restart.valid)))
  else $error("lk_ftq: P2 write in a redirect or restart cycle");

  a_fetch_handshake :
  assert property (@(posedge i_clk) disable iff (checks_off)
      (o_fetch_req.valid && !i_fetch_ready && !i_redirect.valid && !i_restart.valid) |=>
      o_fetch_req.valid || i_redirect.valid || i_restart.valid)
  else $error("lk_ftq: fetch request withdrawn without a redirect");

  // Pairs: position 1 only with position 0
  a_p2_pair :
  assert property (@(posedge i_clk) disable iff (checks_off)
      i_p2_pred[1].valid |-> i_p2_pred[0].valid)
  else $error("lk_ftq: P2 block 1 without block 0");

  for (genvar e = 0; e < FTQ_ENTRIES; e++) begin : g_pair_check
    a_pair_written :
    assert property (@(posedge i_clk) disable iff (checks_off) written_r[e][1] |-> written_r[e][0])
    else $error("lk_ftq: entry %0d holds position 1 without position 0", e);
  end

  a_fetch_second_written :
  assert property (@(posedge i_clk) disable iff (checks_off)
      o_fetch_req.valid && fetch_second |-> written_r[fetch_r[FTQ_ENTRY_W-1:0]][1])
  else
    $error("lk_ftq: second block of restart entry %0d fetched but not written", o_fetch_req.entry);

  a_fetch_pair :
  assert property (@(posedge i_clk) disable iff (checks_off)
      o_fetch_req.valid |-> o_fetch_req.blk_valid[0])
  else $error("lk_ftq: fetch of entry %0d without position 0", o_fetch_req.entry);

  for (genvar k = 0; k < 2; k++) begin : g_block_check
    a_actual_written :
    assert property (@(posedge i_clk) disable iff (checks_off) i_align_actual[k].valid |->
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
    read_r        <= rst_n_r;
  end

  a_ahead_first :
  assert property (@(posedge i_clk) disable iff (checks_off)
      (read_r && move0_valid) |-> (move0.entry[FTQ_ENTRY_W-1:0] == ahead_entry_r))
  else
    $error(
        "lk_ftq: block %0d.%0d moves but entry %0d was read", move0.entry, move0.pos, ahead_entry_r
    );

  a_ahead_second :
  assert property (@(posedge i_clk) disable iff (checks_off) (read_r && move1_valid) |->
      (move1.entry[FTQ_ENTRY_W-1:0] == ahead_entry_r) ||
      (move1.entry[FTQ_ENTRY_W-1:0] == ahead_entry_r + FTQ_ENTRY_W'(1)))
  else
    $error("lk_ftq: second block %0d.%0d moves outside the entries read", move1.entry, move1.pos);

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
    if (!rst_n_r) begin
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
    automatic entry_t e = hist_rd_idx_r.entry;
    automatic logic   p = hist_rd_idx_r.pos;
    shadow_rec_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      shadow_rec_ok &= o_hist_rd.types[i] === ((shadow_seen_r[e][p] && shadow_known_r[e][p][i]) ?
          shadow_types_r[e][p][i] : blk_r[e][p].types[i]);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_read_check
    a_retire_read :
    assert property (@(posedge i_clk) disable iff (checks_off)
        (read_r && o_retire[k].valid) |-> shadow_retire_ok[k])
    else
      $error(
          "lk_ftq: retire fields of block %0d.%0d differ from those written",
          o_retire[k].ftq.entry,
          o_retire[k].ftq.pos
      );
  end

  a_rec_read :
  assert property (@(posedge i_clk) disable iff (checks_off) read_r |-> shadow_rec_ok)
  else
    $error(
        "lk_ftq: recovery types of block %0d.%0d differ from those written",
        hist_rd_idx_r.entry,
        hist_rd_idx_r.pos
    );
`endif

endmodule
