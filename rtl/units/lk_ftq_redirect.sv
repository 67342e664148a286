// Truncation of redirected blocks and the history read port. A live redirect
// records in the named block where it now ends and whether the named
// instruction ran, and every later read of that block (history recovery and
// retire) takes these fields in place of the prediction.
module lk_ftq_redirect
  import lk_pkg::*;
  import lk_ftq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Queue writes
    input logic                   i_p2_write,
    input logic [FTQ_ENTRY_W-1:0] i_wr_entry,
    input logic                   i_bad_write,
    input logic [FTQ_ENTRY_W-1:0] i_bad_entry,

    // Redirect
    input redirect_t i_redirect,
    input logic      i_redirect_live,

    // Blocks as predicted, and whether align reported their actual slots
    input ftq_blk_t i_blk [FTQ_ENTRIES][2],
    input logic     i_seen[FTQ_ENTRIES][2],

    // History read port, with the recovery row read in the cycle before
    input  ftq_idx_t           i_hist_rd_idx,
    output ftq_recover_t       o_hist_rd,
    input  ftq_rec_t     [1:0] i_rec,

    // Truncation of every block
    output logic  o_cut      [FTQ_ENTRIES][2],
    output logic  o_cut_exec [FTQ_ENTRIES][2],
    output logic  o_cut_taken[FTQ_ENTRIES][2],
    output slot_t o_cut_slot [FTQ_ENTRIES][2],
    output pc_t   o_cut_next [FTQ_ENTRIES][2]
);

  logic  cut_r           [FTQ_ENTRIES][2];
  logic  cut_exec_r      [FTQ_ENTRIES][2];
  logic  cut_taken_r     [FTQ_ENTRIES][2];
  slot_t cut_slot_r      [FTQ_ENTRIES][2];
  pc_t   cut_next_r      [FTQ_ENTRIES][2];

  logic  cut_exec;
  logic  cut_taken;
  pc_t   cut_next;
  logic  unused_redirect;

  // Truncation marks, cleared when P2 writes the entry again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        for (int p = 0; p < 2; p++) cut_r[e][p] <= 1'b0;
      end
    end else begin
      if (i_p2_write) begin
        for (int p = 0; p < 2; p++) cut_r[i_wr_entry][p] <= 1'b0;
      end
      if (i_bad_write) begin
        for (int p = 0; p < 2; p++) cut_r[i_bad_entry][p] <= 1'b0;
      end
      if (i_redirect_live) cut_r[i_redirect.ftq.entry][i_redirect.ftq.pos] <= 1'b1;
    end
  end

  // Where a block ends now: the truncation if any, else its prediction
  function automatic logic hist_exit_valid(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos])
      return cut_exec_r[idx.entry][idx.pos] && cut_taken_r[idx.entry][idx.pos];
    return i_blk[idx.entry][idx.pos].exit_valid;
  endfunction

  function automatic slot_t hist_exit_slot(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos]) return cut_slot_r[idx.entry][idx.pos];
    return i_blk[idx.entry][idx.pos].exit_slot;
  endfunction

  function automatic pc_t hist_exit_next(ftq_idx_t idx);
    if (cut_r[idx.entry][idx.pos]) return cut_next_r[idx.entry][idx.pos];
    return i_blk[idx.entry][idx.pos].next;
  endfunction

  // Outcome of a redirected block: where it now ends and whether the named instruction ran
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

  // Written per entry through decoded enables, so each array is a bank of
  // registers with constant write positions rather than an indexed memory
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < FTQ_ENTRIES; e++) begin
      for (int p = 0; p < 2; p++) begin
        if (i_redirect_live && (i_redirect.ftq.entry == FTQ_ENTRY_W'(e)) &&
            (i_redirect.ftq.pos == 1'(p))) begin
          cut_slot_r[e][p]  <= i_redirect.slot;
          cut_exec_r[e][p]  <= cut_exec;
          cut_taken_r[e][p] <= cut_taken;
          cut_next_r[e][p]  <= cut_next;
        end
      end
    end
  end

  // History read port. The recovery file was read for the block of last cycle's
  // redirect, which is the block lk_hist names now.
  logic [SLOTS-1:0] rec_known;

  always_comb begin
    rec_known = i_seen[i_hist_rd_idx.entry][i_hist_rd_idx.pos] ? i_rec[i_hist_rd_idx.pos].known :
        '0;
    o_hist_rd.start = i_blk[i_hist_rd_idx.entry][i_hist_rd_idx.pos].start;
    o_hist_rd.nslots = i_blk[i_hist_rd_idx.entry][i_hist_rd_idx.pos].nslots;
    for (int i = 0; i < SLOTS; i++) begin
      o_hist_rd.types[i] = rec_known[i] ? i_rec[i_hist_rd_idx.pos].types[i] :
          i_blk[i_hist_rd_idx.entry][i_hist_rd_idx.pos].types[i];
    end
    o_hist_rd.exit_valid = hist_exit_valid(i_hist_rd_idx);
    o_hist_rd.exit_slot  = hist_exit_slot(i_hist_rd_idx);
    for (int i = 0; i < SLOTS; i++) begin
      o_hist_rd.cond[i] = is_cond(o_hist_rd.types[i]) && (SLOT_CNT_W'(i) < o_hist_rd.nslots);
    end
  end

  assign o_cut = cut_r;
  assign o_cut_exec = cut_exec_r;
  assign o_cut_taken = cut_taken_r;
  assign o_cut_slot = cut_slot_r;
  assign o_cut_next = cut_next_r;

  // Fields the truncation does not use
  assign unused_redirect = ^{i_redirect.valid, i_redirect.priv, i_redirect.sfence,
                             i_redirect.clear_slots, i_redirect.ras_op,
                             i_redirect.target[XLEN-1:PC_W]};

endmodule
