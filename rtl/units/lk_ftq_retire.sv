// FTQ retire. The back end names the youngest block it has retired, and every
// block up to it then moves out in order, two a cycle, to the update queue. The
// entry of the last block moved stays as the head until a younger block moves,
// and the register-file rows of the next cycle's moves are named one cycle ahead.
module lk_ftq_retire
  import lk_pkg::*;
  import lk_ftq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Back-end retire and the update queue
    input  logic                i_retire_valid,
    input  ftq_idx_t            i_retire_ftq,
    input  logic                i_retire_ready,
    output retire_block_t [1:0] o_retire,

    // Redirect and the write pointer
    input logic      i_redirect_live,
    input ftq_idx_t  i_redirect_ftq,
    input ftq_eptr_t i_wr,

    // Queue contents
    input ftq_blk_t       i_blk      [FTQ_ENTRIES][2],
    input logic     [1:0] i_written  [FTQ_ENTRIES],
    input logic           i_seen     [FTQ_ENTRIES][2],
    input logic           i_cut      [FTQ_ENTRIES][2],
    input logic           i_cut_exec [FTQ_ENTRIES][2],
    input logic           i_cut_taken[FTQ_ENTRIES][2],
    input slot_t          i_cut_slot [FTQ_ENTRIES][2],
    input pc_t            i_cut_next [FTQ_ENTRIES][2],

    // Register files: rows read last cycle, and the entry to read for next cycle
    input  ftq_late_t   [            1:0][1:0] i_late,
    input  ftq_actual_t [            1:0][1:0] i_actual,
    output logic        [FTQ_ENTRY_W-1:0]      o_ahead_entry,

    // Pointers and moves
    output ftq_eptr_t o_head,
    output ftq_bptr_t o_ret,
    output ftq_bptr_t o_ret_end,
    output ftq_bptr_t o_move0,
    output ftq_bptr_t o_move1,
    output logic      o_move0_valid,
    output logic      o_move1_valid
);

  typedef logic [FTQ_ENTRY_W-1:0] entry_t;

  ftq_eptr_t head_r;
  ftq_bptr_t ret_r;
  ftq_bptr_t ret_end_r;

  ftq_bptr_t retire_named;
  ftq_bptr_t retire_end;
  ftq_bptr_t ret_end_nxt;
  ftq_bptr_t move0;
  ftq_bptr_t move1;
  logic      move0_valid;
  logic      move1_valid;
  logic      retire_take;
  ftq_bptr_t ret_nxt;
  logic      ret_nxt_second;
  entry_t    ahead_entry;

  // Youngest retired block
  assign retire_named.entry = to_ptr(head_r, i_retire_ftq.entry);
  assign retire_named.pos = i_retire_ftq.pos;

  assign retire_end = next_block(retire_named, i_written[i_retire_ftq.entry][1]);

  // A redirect at position 0 drops position 1, so a retire end there moves on
  // to the next entry, in the cycle of the redirect or later
  always_comb begin
    ret_end_nxt = ret_end_r;
    if (i_retire_valid && block_before(ret_end_r, retire_end)) ret_end_nxt = retire_end;
    if (i_redirect_live && !i_redirect_ftq.pos && ret_end_nxt.pos &&
        (ret_end_nxt.entry[FTQ_ENTRY_W-1:0] == i_redirect_ftq.entry)) begin
      ret_end_nxt.entry = ret_end_nxt.entry + ftq_eptr_t'(1);
      ret_end_nxt.pos   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ret_end_r <= '0;
    else ret_end_r <= ret_end_nxt;
  end

  // Moves
  always_comb begin
    move0 = ret_r;
    if (move0.pos && !i_written[move0.entry[FTQ_ENTRY_W-1:0]][1]) begin
      move0.entry = move0.entry + ftq_eptr_t'(1);
      move0.pos   = 1'b0;
    end
    move1 = next_block(move0, i_written[move0.entry[FTQ_ENTRY_W-1:0]][1]);
    move0_valid = block_before(move0, ret_end_r);
    move1_valid = move0_valid && block_before(move1, ret_end_r);
  end

  assign retire_take = move0_valid && i_retire_ready;

  always_comb begin
    ret_nxt = ret_r;
    if (retire_take) begin
      ret_nxt = move1_valid ? next_block(move1, i_written[move1.entry[FTQ_ENTRY_W-1:0]][1]) : move1;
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
    ret_nxt_second = i_written[ret_nxt.entry[FTQ_ENTRY_W-1:0]][1] &&
        !(i_redirect_live && !i_redirect_ftq.pos &&
          (i_redirect_ftq.entry == ret_nxt.entry[FTQ_ENTRY_W-1:0]));
    ahead_entry = ret_nxt.entry[FTQ_ENTRY_W-1:0];
    if (ret_nxt.pos && !ret_nxt_second) ahead_entry = ahead_entry + FTQ_ENTRY_W'(1);
  end

  // Retired block
  function automatic retire_block_t make_retire(ftq_bptr_t blk);
    retire_block_t out;
    ftq_idx_t      idx;
    ftq_late_t     late;
    ftq_actual_t   actual;
    idx.entry = blk.entry[FTQ_ENTRY_W-1:0];
    idx.pos = blk.pos;
    late = i_late[idx.entry[0]][idx.pos];
    actual = i_actual[idx.entry[0]][idx.pos];

    out.valid = 1'b1;
    out.ftq = idx;
    out.start = i_blk[idx.entry][idx.pos].start;
    out.pred_types = i_blk[idx.entry][idx.pos].types;
    out.pred_dir = late.dir;
    out.btb_hit = late.btb_hit;
    out.btb_way = late.btb_way;
    out.ind_hit = late.ind_hit;
    out.pred_second_target = late.second_target;
    out.snap = late.snap;
    out.alt = late.alt;
    out.pred_exit_valid = i_blk[idx.entry][idx.pos].exit_valid;
    out.pred_exit_slot = i_blk[idx.entry][idx.pos].exit_slot;
    out.pred_next = i_blk[idx.entry][idx.pos].next;
    out.known = i_seen[idx.entry][idx.pos] ? actual.known : '0;
    for (int i = 0; i < SLOTS; i++) begin
      out.types[i] = out.known[i] ? actual.types[i] : i_blk[idx.entry][idx.pos].types[i];
    end
    out.offsets = actual.offsets;
    out.long_valid = i_seen[idx.entry][idx.pos] && actual.long_valid;
    out.long_target = actual.long_target;
    out.long_slot = actual.long_slot;

    // The alternate outcome happened: the named instruction at the alternate
    // slot ran and went the alternate way
    out.alt_hit = late.alt.valid && i_cut[idx.entry][idx.pos] &&
        i_cut_exec[idx.entry][idx.pos] && (i_cut_slot[idx.entry][idx.pos] == late.alt.slot) &&
        (i_cut_taken[idx.entry][idx.pos] == late.alt.taken);

    // Without an exit, nslots counts the slots whose instructions ran
    if (i_cut[idx.entry][idx.pos]) begin
      out.exit_valid = i_cut_exec[idx.entry][idx.pos];
      out.exit_slot = i_cut_slot[idx.entry][idx.pos];
      out.exit_taken = i_cut_exec[idx.entry][idx.pos] && i_cut_taken[idx.entry][idx.pos];
      out.next = i_cut_next[idx.entry][idx.pos];
      out.nslots     = i_cut_exec[idx.entry][idx.pos] ?
          SLOT_CNT_W'(i_cut_slot[idx.entry][idx.pos]) + SLOT_CNT_W'(1) :
          SLOT_CNT_W'(i_cut_slot[idx.entry][idx.pos]);
    end else begin
      out.exit_valid = i_blk[idx.entry][idx.pos].exit_valid;
      out.exit_slot  = i_blk[idx.entry][idx.pos].exit_slot;
      out.exit_taken = i_blk[idx.entry][idx.pos].exit_valid;
      out.next       = i_blk[idx.entry][idx.pos].next;
      out.nslots     = i_blk[idx.entry][idx.pos].nslots;
    end
    return out;
  endfunction

  always_comb begin
    o_retire[0] = '0;
    o_retire[1] = '0;
    if (move0_valid) o_retire[0] = make_retire(move0);
    if (move1_valid) o_retire[1] = make_retire(move1);
  end

  assign o_ahead_entry = ahead_entry;
  assign o_head = head_r;
  assign o_ret = ret_r;
  assign o_ret_end = ret_end_r;
  assign o_move0 = move0;
  assign o_move1 = move1;
  assign o_move0_valid = move0_valid;
  assign o_move1_valid = move1_valid;

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  // The retire checks judge the antecedent only out of reset. The unit's reset is a register,
  // so in the first cycle with the IFU's reset input high a retire is offered and ignored, and
  // disable iff would see the register already high at the edge that ends that cycle.
  a_retire_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_rst_n && i_retire_valid |->
      entry_before(
      retire_named.entry, i_wr
  ) && i_written[i_retire_ftq.entry][i_retire_ftq.pos])
  else
    $error(
        "lk_ftq_retire: retire names block %0d.%0d beyond the write pointer",
        i_retire_ftq.entry,
        i_retire_ftq.pos
    );

  a_retire_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_rst_n && i_retire_valid |-> (retire_end == ret_end_r) || block_before(
      ret_end_r, retire_end
  ))
  else $error("lk_ftq_retire: retire names a block older than one already retired");

  a_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) (ret_r == ret_end_r) || block_before(
      ret_r, ret_end_r
  ))
  else $error("lk_ftq_retire: retire pointer passed the youngest retired block");

  a_retire_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) ret_end_r.entry == i_wr || entry_before(
      ret_end_r.entry, i_wr
  ) || ((ret_end_r.entry == i_wr + ftq_eptr_t'(1)) && !ret_end_r.pos) ||
      ((ret_end_r.entry == i_wr) && !ret_end_r.pos))
  else $error("lk_ftq_retire: retire passed the write pointer");

  a_head_at_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      (ret_r.entry == head_r) || (ret_r.entry == head_r + ftq_eptr_t'(1)))
  else
    $error(
        "lk_ftq_retire: retire pointer %0d is not at or after the kept entry %0d",
        ret_r.entry,
        head_r
    );

  // The two moves are adjacent blocks
  a_retire_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_retire[1].valid |->
      o_retire[0].valid && (move1 == next_block(
      move0, i_written[move0.entry[FTQ_ENTRY_W-1:0]][1]
  )))
  else $error("lk_ftq_retire: second retired block does not follow the first");

  for (genvar k = 0; k < 2; k++) begin : g_block_check
    a_retire_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
        o_retire[k].valid |-> i_written[o_retire[k].ftq.entry][o_retire[k].ftq.pos])
    else
      $error(
          "lk_ftq_retire: retired block %0d.%0d was never written",
          o_retire[k].ftq.entry,
          o_retire[k].ftq.pos
      );
  end
`endif

endmodule
