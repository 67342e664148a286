// Speculative global and path history. Lookup states travel with each pair;
// in P1 we advance the pair's second state by the claimed updates of the
// block before the pair and of its first block, which gives the exact history
// before each of the pair's blocks. Those states index the next pair and, in
// P2, become the blocks' recovery entries, together with the state after the
// alternate cut. The buffer takes the bits of every block P2 writes. A redirect
// reads its block's entry in the cycle it arrives and restores from it in the
// next.
module lk_hist_ghist
  import lk_pkg::*;
  import lk_hist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Recovery
    input  logic           i_rec_read,
    input  ftq_idx_t       i_rec_read_idx,
    input  hist_redirect_t i_recover,
    input  ftq_recover_t   i_ftq_rd,
    output ras_recover_t   o_ras_recover,
    output hist_state_t    o_restart_state,

    // Pair in P1: its second state and the claims behind it
    input  hist_state_t i_p1_base,
    input  hist_upd_t   i_p1_pred_upd,
    input  path_bits_t  i_p1_pred_bits,
    input  hist_upd_t   i_p1_sel_upd,
    input  path_bits_t  i_p1_sel_bits,
    output hist_state_t o_p1_first,
    output hist_state_t o_p1_second,

    // P2 write, with the exact states before both blocks
    input logic              i_p2_valid,
    input pred_block_t [1:0] i_p2_pred,
    input hist_state_t [1:0] i_p2_before,
    input ftq_idx_t          i_wr_idx,

    // Entry of a restart that fetch delivers as a fault
    input logic     i_bad_write,
    input ftq_idx_t i_bad_idx,

    // Oldest block a redirect can still name
    input  logic     i_retired,
    input  ftq_idx_t i_retired_idx,
    output logic     o_window_full
);

  // History state
  hist_state_t                   held_r;
  logic        [  GHIST_BUF-1:0] buffer_r;
  logic        [GHIST_PTR_W-1:0] ptr_r;
  logic        [GHIST_PTR_W-1:0] oldest_r;

  // Recovery
  rec_entry_t                    rec;
  logic                          alt_ok;
  path_bits_t                    exit_bits;
  logic                          alt_use;
  logic        [      SLOTS-1:0] below_mask;
  logic                          is_after;
  logic                          applies;
  logic                          taken_bit;
  logic                          named_cond;
  path_bits_t                    rec_target_bits;
  logic        [ IND_HASH_W-1:0] cut_hash;
  hist_upd_t                     rec_upd;
  hist_state_t                   general;
  hist_state_t                   restored;
  logic        [  GHIST_BUF-1:0] restored_buffer;
  ras_op_e                       named_op;
  slot_type_e                    named_type;

  // P2 write
  logic        [  GHIST_BUF-1:0] p2_buffer1;
  logic        [  GHIST_BUF-1:0] p2_buffer2;
  logic        [GHIST_PTR_W-1:0] p2_ptr;
  rec_entry_t  [            1:0] p2_entry;
  logic        [            1:0] p2_alt_ok;
  path_bits_t                    p2_exit_bits    [2];
  path_bits_t                    p2_cut_bits     [2];
  logic                          wr_en;
  logic        [FTQ_ENTRY_W-1:0] wr_entry;
  logic        [            1:0] wr_pos;
  rec_entry_t  [            1:0] wr_data;
  logic        [            1:0] wr_alt_ok;
  path_bits_t                    wr_exit_bits    [2];
  logic        [GHIST_PTR_W-1:0] retired_ptr;

  // Window
  logic        [GHIST_PTR_W-1:0] window_used;
  logic                          unused_bits;

  // States after the claims of the pair in P1
  assign o_p1_first  = hist_step(i_p1_base, i_p1_pred_upd, i_p1_pred_bits, buffer_r);
  assign o_p1_second = hist_step(o_p1_first, i_p1_sel_upd, i_p1_sel_bits, buffer_r);

  // Corrected update of the named block
  always_comb begin
    below_mask = '0;
    for (int i = 0; i < SLOTS; i++) below_mask[i] = slot_t'(i) < i_recover.slot;
    named_cond = i_ftq_rd.cond[i_recover.slot];
    named_type = i_ftq_rd.types[i_recover.slot];
    is_after   = (i_recover.src == SRC_BE) && (i_recover.kind == RD_TRAP) && i_recover.after;

    // The named instruction's own outcome
    if (i_recover.src != SRC_BE) begin
      applies   = !i_recover.refetch;
      taken_bit = i_recover.taken;
    end else if (i_recover.kind == RD_BRANCH) begin
      applies   = 1'b1;
      taken_bit = i_recover.taken;
    end else if (is_after) begin
      applies   = 1'b1;
      taken_bit = i_ftq_rd.exit_valid && (i_ftq_rd.exit_slot == i_recover.slot);
    end else begin
      applies   = 1'b0;
      taken_bit = 1'b0;
    end

    rec_upd.nt_count = count_ones(i_ftq_rd.cond & below_mask) +
        SLOT_CNT_W'(applies && named_cond && !taken_bit);
    rec_upd.taken = applies && taken_bit;
    rec_target_bits = is_after ? exit_bits : i_recover.target_bits;

    // Stack action of the named instruction
    if (i_recover.src != SRC_BE) named_op = i_recover.refetch ? RAS_NONE : i_recover.ras_op;
    else if (rec_upd.taken) named_op = slot_ras_op(named_type);
    else named_op = RAS_NONE;
  end

  // A back-end branch at the block's last conditional, resolved the other way,
  // takes the state precomputed at P2 and skips the count over the FTQ slots
  assign cut_hash = rec.cut.snap.ipath[IND_HASH_W-1:0] ^
      {rec.prior.snap.ipath[IND_HASH_W-2:0], 1'b0};
  assign alt_use = i_recover.valid && alt_ok && (i_recover.src == SRC_BE) &&
      (i_recover.kind == RD_BRANCH) && (i_recover.slot == rec.alt_slot) &&
      (i_recover.taken == rec.alt_taken) &&
      (!i_recover.taken || ((i_recover.target_bits.path == rec.cut.snap.phist[1:0]) &&
      (i_recover.target_bits.hash == cut_hash)));

  assign general = hist_step_late(rec.prior, rec_upd, rec_target_bits, buffer_r);
  assign restored = alt_use ? rec.cut : general;
  assign restored_buffer = hist_push(buffer_r, rec.prior.snap.ptr, rec_upd);

  always_comb begin
    o_ras_recover.valid = i_recover.valid;
    o_ras_recover.ftq = i_recover.ftq;
    o_ras_recover.op = named_op;
    o_ras_recover.ret_addr = i_ftq_rd.start + pc_t'({i_recover.slot, 1'b0}) + pc_t'(2);
  end

  // State of a restart: the restored one, or the one kept for a late restart.
  // The general correction is the latest input, so it passes the last mux only.
  assign o_restart_state = (i_recover.valid && !alt_use) ? general : (alt_use ? rec.cut : held_r);

  // P2 write: buffer bits of both blocks, and their recovery entries
  assign p2_buffer1 = hist_push(buffer_r, i_p2_before[0].snap.ptr, i_p2_pred[0].upd);
  assign p2_buffer2 = i_p2_pred[1].valid ? hist_push(
      p2_buffer1, i_p2_before[1].snap.ptr, i_p2_pred[1].upd
  ) : p2_buffer1;

  // Pointer after the last block written
  always_comb begin
    p2_ptr = '0;
    for (int k = 0; k < 2; k++) begin
      if (k == 0 || i_p2_pred[k].valid) begin
        p2_ptr = i_p2_before[k].snap.ptr + GHIST_PTR_W'(upd_len(i_p2_pred[k].upd));
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      p2_entry[k].prior = i_p2_before[k];
      p2_cut_bits[k] = path_bits_of(i_p2_pred[k].alt.cut_next[16:1]);
      p2_entry[k].cut =
          hist_step(i_p2_before[k], i_p2_pred[k].alt.cut_upd, p2_cut_bits[k], buffer_r);
      p2_entry[k].alt_slot = i_p2_pred[k].alt.slot;
      p2_entry[k].alt_taken = i_p2_pred[k].alt.taken;
      p2_alt_ok[k] = i_p2_pred[k].alt.valid;
      p2_exit_bits[k] = path_bits_of(i_p2_pred[k].next[16:1]);
    end
  end

  // Recovery entry writes: P2, or the placeholder of a bad restart
  always_comb begin
    wr_en    = i_p2_valid || i_bad_write;
    wr_entry = i_p2_valid ? i_wr_idx.entry : i_bad_idx.entry;
    wr_pos   = i_p2_valid ? {i_p2_pred[1].valid, 1'b1} : 2'b11;
    for (int k = 0; k < 2; k++) begin
      if (i_p2_valid) begin
        wr_data[k]      = p2_entry[k];
        wr_alt_ok[k]    = p2_alt_ok[k];
        wr_exit_bits[k] = p2_exit_bits[k];
      end else begin
        wr_data[k]       = '0;
        wr_data[k].prior = o_restart_state;
        wr_data[k].cut   = o_restart_state;
        wr_alt_ok[k]     = 1'b0;
        wr_exit_bits[k]  = '0;
      end
    end
  end

  lk_hist_rec u_rec (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_en           (i_rec_read),
      .i_rd_idx          (i_rec_read_idx),
      .o_rd_entry        (rec),
      .i_wr_en           (wr_en),
      .i_wr_entry        (wr_entry),
      .i_wr_pos          (wr_pos),
      .i_wr_data         (wr_data),
      .i_wr_alt_ok       (wr_alt_ok),
      .i_wr_exit_bits    (wr_exit_bits),
      .i_named_valid     (i_recover.valid),
      .i_named_idx       (i_recover.ftq),
      .i_named_bits_valid(rec_upd.taken && !is_after),
      .i_named_bits      (i_recover.target_bits),
      .o_named_alt_ok    (alt_ok),
      .o_named_exit_bits (exit_bits),
      .i_retired_idx     (i_retired_idx),
      .o_retired_ptr     (retired_ptr)
  );

  // History registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      buffer_r <= '0;
      ptr_r    <= '0;
    end else if (i_recover.valid) begin
      held_r   <= restored;
      buffer_r <= restored_buffer;
      ptr_r    <= restored.snap.ptr;
    end else if (i_p2_valid) begin
      buffer_r <= p2_buffer2;
      ptr_r    <= p2_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) oldest_r <= '0;
    else if (i_retired) oldest_r <= retired_ptr;
  end

  assign window_used   = ptr_r - oldest_r;
  assign o_window_full = int'(window_used) > HIST_WINDOW;

  assign unused_bits   = ^{i_wr_idx.pos, i_bad_idx.pos, i_ftq_rd.nslots};

  // The long tables must never reach the two blocks the buffer may still lack
  if (TAGE_HIST_LEN[1] > RECENT_W || TAGE_HIST_LEN[2] - MAX_UPD_BITS < 2 * MAX_UPD_BITS)
  begin : g_bad_recent
    $error("lk_hist_ghist: RECENT_W does not cover the short tables");
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  // History bits the tables reach, newest first
  logic [MAX_HIST_LEN-1:0] history_view;

  always_comb begin
    for (int i = 0; i < MAX_HIST_LEN; i++) history_view[i] = buffer_r[ptr_r-GHIST_PTR_W'(i)];
  end

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) !(i_recover.valid && i_p2_valid))
  else $error("lk_hist_ghist: recovery and P2 write in one cycle");

  a_p2_not_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) !(i_rec_read && i_p2_valid))
  else $error("lk_hist_ghist: P2 write in a redirect cycle");

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      int'(window_used) <= GHIST_BUF - MAX_HIST_LEN)
  else $error("lk_hist_ghist: speculative history overran the recovery window");

  a_alt_cut_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) alt_use |-> (rec.cut == general))
  else $error("lk_hist_ghist: precomputed cut differs from the corrected history");

  c_alt_cut_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) alt_use);

  a_second_follows_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) (i_p2_valid && i_p2_pred[1].valid) |->
      (i_p2_before[1] == hist_step(
      i_p2_before[0], i_p2_pred[0].upd, path_bits_of(i_p2_pred[0].next[16:1]), buffer_r
  )))
  else $error("lk_hist_ghist: second block's state does not follow the first block's update");

  for (genvar k = 0; k < 2; k++) begin : g_update_length
    a_update_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) (i_p2_valid && i_p2_pred[k].valid) |->
        (upd_len(
        i_p2_pred[k].upd
    ) <= UPD_LEN_W'(MAX_UPD_BITS)))
    else $error("lk_hist_ghist: block update longer than %0d bits", MAX_UPD_BITS);
  end
`endif

endmodule
