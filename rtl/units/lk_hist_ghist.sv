// Speculative global and path history with one recovery entry per FTQ block.
// The history advances at P2 by each predicted block's update, and the entry of
// the block is written with the history before it. A redirect reads the entry
// of the named block in the cycle it arrives, and in the next cycle the history
// is restored from it and advanced by the block's corrected update.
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

    // P2 write
    input logic              i_p2_valid,
    input pred_block_t [1:0] i_p2_pred,
    input ftq_idx_t          i_wr_idx,

    // Next lookup after an L0 hit
    input logic            i_claim_valid,
    input hist_upd_t       i_claim_upd,
    input logic      [1:0] i_claim_target_bits,

    // Entry of a restart that fetch delivers as a fault
    input logic     i_bad_write,
    input ftq_idx_t i_bad_idx,

    // Oldest block a redirect can still name
    input logic     i_retired,
    input ftq_idx_t i_retired_idx,

    // Snapshots
    output hist_snap_t o_snap_cur,
    output hist_snap_t o_snap_next,
    output logic       o_window_full
);

  localparam int SNAP_W = $bits(hist_snap_t);

  // History state
  hist_snap_t                   snap_r;
  logic       [  GHIST_BUF-1:0] buffer_r;
  logic       [GHIST_PTR_W-1:0] oldest_r;
  logic       [GHIST_PTR_W-1:0] rec_ptr_r       [FTQ_ENTRIES][2];
  logic       [            1:0] rec_bits_r      [FTQ_ENTRIES][2];

  // Recovery entry RAM, one row per FTQ entry holding both positions
  logic                         ram_en;
  logic                         ram_we;
  logic       [FTQ_ENTRY_W-1:0] ram_addr;
  hist_snap_t [            1:0] ram_wdata;
  hist_snap_t [            1:0] ram_rdata;

  // Recovery
  hist_snap_t                   rec_snap;
  logic       [      SLOTS-1:0] below_mask;
  logic                         is_after;
  logic                         applies;
  logic                         taken_bit;
  logic                         named_cond;
  logic       [            1:0] rec_target_bits;
  hist_upd_t                    rec_upd;
  hist_snap_t                   restored;
  logic       [  GHIST_BUF-1:0] restored_buffer;
  ras_op_e                      named_op;
  slot_type_e                   named_type;

  // P2 advance
  hist_snap_t                   p2_snap0;
  hist_snap_t                   p2_snap1;
  hist_snap_t                   p2_snap2;
  logic       [  GHIST_BUF-1:0] p2_buffer1;
  logic       [  GHIST_BUF-1:0] p2_buffer2;

  // Window
  logic       [GHIST_PTR_W-1:0] window_used;
  logic                         unused_bits;

  // Recovery entry of the named block
  assign rec_snap = ram_rdata[i_recover.ftq.pos];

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
    rec_target_bits = is_after ? rec_bits_r[i_recover.ftq.entry][i_recover.ftq.pos] :
        i_recover.target_bits;

    // Stack action of the named instruction
    if (i_recover.src != SRC_BE) named_op = i_recover.refetch ? RAS_NONE : i_recover.ras_op;
    else if (rec_upd.taken) named_op = slot_ras_op(named_type);
    else named_op = RAS_NONE;
  end

  assign restored = hist_advance(rec_snap, rec_upd, rec_target_bits, buffer_r);
  assign restored_buffer = hist_push(buffer_r, rec_snap.ptr, rec_upd);

  always_comb begin
    o_ras_recover.valid = i_recover.valid;
    o_ras_recover.ftq = i_recover.ftq;
    o_ras_recover.op = named_op;
    o_ras_recover.ret_addr = i_ftq_rd.start + pc_t'({i_recover.slot, 1'b0}) + pc_t'(2);
  end

  // P2 advance, position 0 then position 1
  assign p2_snap0 = snap_r;
  assign p2_snap1 = hist_advance(snap_r, i_p2_pred[0].upd, i_p2_pred[0].next[2:1], buffer_r);
  assign p2_buffer1 = hist_push(buffer_r, snap_r.ptr, i_p2_pred[0].upd);
  assign p2_snap2 = i_p2_pred[1].valid ? hist_advance(
      p2_snap1, i_p2_pred[1].upd, i_p2_pred[1].next[2:1], p2_buffer1
  ) : p2_snap1;
  assign p2_buffer2 = i_p2_pred[1].valid ? hist_push(
      p2_buffer1, p2_snap1.ptr, i_p2_pred[1].upd
  ) : p2_buffer1;

  // Snapshots for P0
  assign o_snap_cur = i_recover.valid ? restored : snap_r;
  assign o_snap_next = i_claim_valid ? hist_advance(
      snap_r, i_claim_upd, i_claim_target_bits, buffer_r
  ) : snap_r;

  assign window_used = snap_r.ptr - oldest_r;
  assign o_window_full = int'(window_used) > HIST_WINDOW;

  // History registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r   <= '0;
      buffer_r <= '0;
    end else if (i_recover.valid) begin
      snap_r   <= restored;
      buffer_r <= restored_buffer;
    end else if (i_p2_valid) begin
      snap_r   <= p2_snap2;
      buffer_r <= p2_buffer2;
    end
  end

  // Recovery entry RAM port: the redirect read wins, and a lost placeholder
  // write only belongs to a block that the same redirect discards.
  always_comb begin
    ram_en    = i_rec_read || i_p2_valid || i_bad_write;
    ram_we    = !i_rec_read && (i_p2_valid || i_bad_write);
    ram_addr  = i_rec_read ? i_rec_read_idx.entry : (i_p2_valid ? i_wr_idx.entry : i_bad_idx.entry);
    ram_wdata = i_p2_valid ? {p2_snap1, p2_snap0} : {o_snap_cur, o_snap_cur};
  end

  lk_ram_1p #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH(2 * SNAP_W)
  ) u_rec_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Pointers and exit target bits per block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        for (int p = 0; p < 2; p++) begin
          rec_ptr_r[e][p]  <= '0;
          rec_bits_r[e][p] <= '0;
        end
      end
    end else begin
      if (i_p2_valid) begin
        rec_ptr_r[i_wr_idx.entry][0]  <= p2_snap0.ptr;
        rec_ptr_r[i_wr_idx.entry][1]  <= p2_snap1.ptr;
        rec_bits_r[i_wr_idx.entry][0] <= i_p2_pred[0].next[2:1];
        rec_bits_r[i_wr_idx.entry][1] <= i_p2_pred[1].next[2:1];
      end else if (i_bad_write && !i_rec_read) begin
        rec_ptr_r[i_bad_idx.entry][0]  <= o_snap_cur.ptr;
        rec_ptr_r[i_bad_idx.entry][1]  <= o_snap_cur.ptr;
        rec_bits_r[i_bad_idx.entry][0] <= '0;
        rec_bits_r[i_bad_idx.entry][1] <= '0;
      end
      if (i_recover.valid && rec_upd.taken && !is_after) begin
        rec_bits_r[i_recover.ftq.entry][i_recover.ftq.pos] <= i_recover.target_bits;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) oldest_r <= '0;
    else if (i_retired) oldest_r <= rec_ptr_r[i_retired_idx.entry][i_retired_idx.pos];
  end

  // Recovery rows hold both positions of an entry
  assign unused_bits = ^{i_rec_read_idx.pos, i_wr_idx.pos, i_bad_idx.pos, i_ftq_rd.nslots};

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_recover.valid && i_p2_valid))
  else $error("lk_hist_ghist: recovery and P2 advance in one cycle");

  a_p2_not_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rec_read && i_p2_valid))
  else $error("lk_hist_ghist: P2 write in a redirect cycle");

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(window_used) <= GHIST_BUF - MAX_HIST_LEN)
  else $error("lk_hist_ghist: speculative history overran the recovery window");

  a_update_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2_valid |-> (upd_len(
      i_p2_pred[0].upd
  ) <= UPD_LEN_W'(MAX_UPD_BITS)))
  else $error("lk_hist_ghist: block update longer than %0d bits", MAX_UPD_BITS);
`endif

endmodule
