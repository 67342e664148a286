// Instruction boundaries, stitching, misfetch checks and the instruction buffer
// A1 parses each fetched block, predecodes every possible instruction and reads the block's
// prediction from the FTQ. A2 trims the block at its exit, raises at most one misfetch redirect
// per cycle and compacts the kept instructions into the buffer. The redirect and the
// actual slot contents leave from registers in the cycle after the block is written, and until
// some redirect arrives we drop every younger block, as we also do after writing an instruction
// with a fetch fault. After writing a fence.i we take no block at all until the redirect, so the
// cache stops fetching behind it.
module lk_align
  import lk_pkg::*;
  import lk_align_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  redirect_t                     i_redirect,
    input  fetch_block_t  [          1:0] i_block,
    input  ftq_idx_t      [          1:0] i_next_ftq,
    output logic                          o_block_ready,
    output ftq_idx_t      [          1:0] o_ftq_rd_idx,
    input  ftq_pred_t     [          1:0] i_ftq_rd,
    output align_actual_t [          1:0] o_actual,
    output int_redirect_t                 o_redirect,
    output inst_t         [DEC_WIDTH-1:0] o_inst,
    output logic          [DEC_WIDTH-1:0] o_inst_valid,
    input  logic                          i_inst_ready
);

  // Reset register
  logic rst_n_r;
  logic open_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // The handshakes are closed by open_r, which is low in exactly the cycles in
  // which rst_n_r is low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else open_r <= 1'b1;
  end

  localparam int BUF_COUNT_W = $clog2(IBUF_DEPTH + 1);
  localparam int WRITE_W = $clog2(SLOTS + 1);

  // A1
  a1_block_t     [            1:0]              a1;
  pc_t           [            1:0]              a1_end;
  logic          [            1:0][       15:0] a1_last_half;
  fault_e        [            1:0]              a1_last_fault;
  logic                                         prev_valid_r;
  pc_t                                          prev_end_r;
  logic          [           15:0]              prev_half_r;
  fault_e                                       prev_fault_r;
  logic                                         accept;
  ftq_idx_t      [            1:0]              rd_idx_r;

  // A2
  a1_block_t     [            1:0]              a2_r;
  logic          [            1:0]              a2_valid_r;
  logic                                         pending_r;
  logic                                         halt_r;
  int_redirect_t                                redirect_r;
  logic          [            1:0]              carry;
  logic          [            1:0][COUNT_W-1:0] count;
  logic          [            1:0][COUNT_W-1:0] count_whole;
  logic          [            1:0][COUNT_W-1:0] need;
  logic          [            1:0]              pred_wait;
  ftq_pred_t     [            1:0]              pred;
  logic          [            1:0]              pred_valid;
  logic          [            1:0][COUNT_W-1:0] room;
  logic          [      COUNT_W:0]              pair_room;
  need_t         [            1:0]              late_need;
  logic          [    COUNT_W-1:0]              lane_offset;
  logic                                         fall_straddle;
  logic          [      SLOTS-1:0][COUNT_W-1:0] whole_le;
  logic          [    COUNT_W-1:0]              whole0;
  align_actual_t [            1:0]              actual_r;
  inst_t         [            1:0][  SLOTS-1:0] lane;
  int_redirect_t [            1:0]              check_redirect;
  logic          [            1:0]              stop;
  logic          [            1:0]              fence_i;
  logic                                         fence_hold_r;
  logic          [            1:0]              pend;
  align_actual_t [            1:0]              actual;
  logic          [            1:0]              cut;
  logic          [BUF_COUNT_W-1:0]              buf_count;
  logic          [BUF_COUNT_W-1:0]              buf_free;
  logic          [BUF_COUNT_W-1:0]              buf_free_read;
  logic          [            1:0]              fit0;
  logic          [            1:0]              fit1;
  logic          [            1:0]              fit_pair;
  logic          [            1:0]              go;
  logic          [            1:0]              write;
  logic                                         live;
  logic                                         finish;
  logic          [    COUNT_W-1:0]              write_count0;
  logic          [    COUNT_W-1:0]              write_count1;
  logic          [    WRITE_W-1:0]              write_count;
  inst_t         [      SLOTS-1:0]              write_lane;
  logic                                         unused_redirect;

  // A1 starts
  lk_align_start u_start0 (
      .i_block     (i_block[0]),
      .i_pred      (i_ftq_rd[0]),
      .i_prev_valid(prev_valid_r),
      .i_prev_end  (prev_end_r),
      .i_prev_half (prev_half_r),
      .i_prev_fault(prev_fault_r),
      .o_block     (a1[0]),
      .o_end_pc    (a1_end[0]),
      .o_last_half (a1_last_half[0]),
      .o_last_fault(a1_last_fault[0])
  );

  lk_align_start u_start1 (
      .i_block     (i_block[1]),
      .i_pred      (i_ftq_rd[1]),
      .i_prev_valid(i_block[0].valid),
      .i_prev_end  (a1_end[0]),
      .i_prev_half (a1_last_half[0]),
      .i_prev_fault(a1_last_fault[0]),
      .o_block     (a1[1]),
      .o_end_pc    (a1_end[1]),
      .o_last_half (a1_last_half[1]),
      .o_last_fault(a1_last_fault[1])
  );

  // The last block taken into A1 is what the next one may continue. A redirect forgets it.
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      prev_valid_r <= 1'b0;
    end else if (i_redirect.valid) begin
      prev_valid_r <= 1'b0;
    end else if (accept) begin
      prev_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      prev_end_r   <= i_block[1].valid ? a1_end[1] : a1_end[0];
      prev_half_r  <= i_block[1].valid ? a1_last_half[1] : a1_last_half[0];
      prev_fault_r <= i_block[1].valid ? a1_last_fault[1] : a1_last_fault[0];
    end
  end

  // A2 checks. Block 1 continues block 0 only when block 0 falls through. We take block 0's
  // exit from the register, not from the check, because block 1 never goes beside a block 0
  // that waits for its prediction.
  assign carry[0] = pending_r && a2_r[0].contig;
  assign fall_straddle = !a2_r[0].pred.exit_valid && a2_r[0].parse[carry[0]].straddle;
  assign carry[1] = (a2_valid_r[0] ? fall_straddle : pending_r) && a2_r[1].contig;

  for (genvar k = 0; k < 2; k++) begin : g_check
    lk_align_check u_check (
        .i_block      (a2_r[k]),
        .i_carry      (carry[k]),
        .i_pred       (pred[k]),
        .o_count      (count[k]),
        .o_count_whole(count_whole[k]),
        .o_lane       (lane[k]),
        .o_redirect   (check_redirect[k]),
        .o_stop       (stop[k]),
        .o_fence_i    (fence_i[k]),
        .o_pend       (pend[k]),
        .o_actual     (actual[k])
    );
    assign cut[k]  = check_redirect[k].valid || stop[k];
    assign need[k] = a2_r[k].need[carry[k]];
  end

  // The FTQ is read for the blocks entering A1. A restart block can reach us before its
  // prediction is written, so a block that took an invalid read into A2 reads again on the same
  // port. It can go in the cycle the read turns valid, checked against the live read and given
  // room for its whole parse, because its exit is not known early enough for the ready.
  // The read index leaves a register to keep the fetched block off the FTQ's read mux. It holds
  // the index of the pair at our input, or of the cache's next pair once this one is taken.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      rd_idx_r[k] <= accept ? i_next_ftq[k] : i_block[k].ftq;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_pred_read
    assign pred_wait[k] = a2_valid_r[k] && !a2_r[k].pred.valid;
    assign o_ftq_rd_idx[k] = pred_wait[k] ? a2_r[k].ftq : rd_idx_r[k];
    assign pred[k] = pred_wait[k] ? i_ftq_rd[k] : a2_r[k].pred;
    assign pred_valid[k] = a2_r[k].pred.valid || i_ftq_rd[k].valid;
    assign room[k] = pred_wait[k] ? a2_r[k].parse[carry[k]].count_le[SLOTS-1] : need[k];
    for (genvar c = 0; c < 2; c++) begin : g_parse
      assign late_need[k][c] = room_need(
          a2_r[k].parse[c].count_le,
          a2_r[k].parse[c].ends,
          a2_r[k].last,
          i_ftq_rd[k].exit_valid,
          i_ftq_rd[k].exit_slot
      );
    end
  end

  // A block goes only with room for every instruction up to its predicted exit in the parse it
  // takes. Whatever the checks cut, they keep no more, so the decision stays off the misfetch
  // logic. The room is found both with and without this cycle's read from the registers, and
  // the decoder's ready only picks one of them at the end.
  assign pair_room = {1'b0, room[0]} + {1'b0, room[1]};
  assign buf_free = BUF_COUNT_W'(IBUF_DEPTH) - buf_count;
  assign buf_free_read = (buf_count > BUF_COUNT_W'(DEC_WIDTH)) ?
      BUF_COUNT_W'(IBUF_DEPTH + DEC_WIDTH) - buf_count : BUF_COUNT_W'(IBUF_DEPTH);
  assign fit0 = {BUF_COUNT_W'(room[0]) <= buf_free_read, BUF_COUNT_W'(room[0]) <= buf_free};
  assign fit1 = {BUF_COUNT_W'(room[1]) <= buf_free_read, BUF_COUNT_W'(room[1]) <= buf_free};
  assign fit_pair = {BUF_COUNT_W'(pair_room) <= buf_free_read, BUF_COUNT_W'(pair_room) <= buf_free};

  always_comb begin
    go[0] = a2_valid_r[0] && pred_valid[0] && fit0[i_inst_ready];
    if (a2_valid_r[0]) begin
      go[1] = a2_valid_r[1] && pred_valid[1] && go[0] && !pred_wait[0] &&
          (pair_room <= (COUNT_W + 1)'(SLOTS)) && fit_pair[i_inst_ready];
    end else begin
      go[1] = a2_valid_r[1] && pred_valid[1] && fit1[i_inst_ready];
    end
  end

  assign live = !halt_r && !i_redirect.valid;
  assign write[0] = go[0] && live;
  assign write[1] = go[1] && live && !(a2_valid_r[0] && cut[0]);
  assign finish = (!a2_valid_r[0] || go[0]) && (!a2_valid_r[1] || go[1]);

  // Merge the pair into the write lanes
  assign write_count0 = write[0] ? count[0] : '0;
  assign write_count1 = write[1] ? count[1] : '0;
  assign write_count = WRITE_W'(write_count0) + WRITE_W'(write_count1);

  // Block 1 only goes together with an uncut block 0 that has its prediction, so its lanes sit
  // behind all of block 0. A waiting block 0 goes alone and keeps every lane.
  assign whole_le = a2_r[0].parse[carry[0]].count_le;
  assign whole0 = a2_r[0].pred.exit_valid ? whole_le[a2_r[0].pred.exit_slot] : whole_le[a2_r[0].last];

  always_comb begin
    if (!a2_valid_r[0]) begin
      lane_offset = '0;
    end else if (pred_wait[0]) begin
      lane_offset = COUNT_W'(SLOTS);
    end else begin
      lane_offset = whole0;
    end
  end

  always_comb begin
    for (int l = 0; l < SLOTS; l++) begin
      if (COUNT_W'(l) < lane_offset) begin
        write_lane[l] = lane[0][l];
      end else begin
        write_lane[l] = lane[1][SLOT_W'(COUNT_W'(l)-lane_offset)];
      end
    end
  end

  // Input handshake, kept off the redirect so no loop forms through the arbiter
  assign o_block_ready = open_r && !fence_hold_r && (halt_r || finish);
  assign accept = o_block_ready && i_block[0].valid;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      a2_valid_r <= '0;
    end else if (i_redirect.valid || halt_r) begin
      a2_valid_r <= '0;
    end else if (finish) begin
      a2_valid_r <= accept ? {i_block[1].valid, 1'b1} : 2'b00;
    end else if (go[0]) begin
      a2_valid_r[0] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      a2_r <= a1;
      for (int k = 0; k < 2; k++) begin
        // A port that served a waiting block read nothing for the block behind it
        if (pred_wait[k]) a2_r[k].pred.valid <= 1'b0;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (pred_wait[k]) begin
          a2_r[k].pred <= i_ftq_rd[k];
          a2_r[k].need <= late_need[k];
        end
      end
    end
  end

  // Carried first half, stop after a cut and the registered redirect
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      pending_r    <= 1'b0;
      halt_r       <= 1'b0;
      fence_hold_r <= 1'b0;
      redirect_r   <= '0;
    end else begin
      if (i_redirect.valid) begin
        pending_r <= 1'b0;
      end else if (write[1]) begin
        pending_r <= pend[1] && !cut[1];
      end else if (write[0]) begin
        pending_r <= pend[0] && !cut[0];
      end

      if (i_redirect.valid) begin
        halt_r <= 1'b0;
      end else if ((write[0] && cut[0]) || (write[1] && cut[1])) begin
        halt_r <= 1'b1;
      end

      // After a fence.i the cache keeps its blocks, so it fetches and refills nothing more
      if (i_redirect.valid) begin
        fence_hold_r <= 1'b0;
      end else if ((write[0] && fence_i[0]) || (write[1] && fence_i[1])) begin
        fence_hold_r <= 1'b1;
      end

      redirect_r <= '0;
      if (write[0] && check_redirect[0].valid) begin
        redirect_r <= check_redirect[0];
      end else if (write[1] && check_redirect[1].valid) begin
        redirect_r <= check_redirect[1];
      end
    end
  end

  assign o_redirect = redirect_r;
  assign unused_redirect = ^{i_redirect.kind, i_redirect.ftq, i_redirect.slot, i_redirect.taken,
                             i_redirect.after, i_redirect.refetch, i_redirect.clear_slots,
                             i_redirect.ras_op, i_redirect.target, i_redirect.priv,
                             i_redirect.sfence};

  // Actual slot contents reach the FTQ the cycle after the write, with the redirect
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (!rst_n_r) begin
        actual_r[k].valid <= 1'b0;
      end else begin
        actual_r[k] <= actual[k];
        actual_r[k].valid <= write[k];
      end
    end
  end

  assign o_actual = actual_r;

  // Instruction buffer. Our own redirect names the youngest written instruction, so it keeps
  // the buffer. Lanes past the count land in free entries, so we write them whenever A2 holds a
  // block, which keeps the cut and the redirect off the entry muxes.
  lk_align_buf u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_flush      (i_redirect.valid && (i_redirect.src != SRC_ALIGN)),
      .i_write_valid(|a2_valid_r),
      .i_write_count(write_count),
      .i_write      (write_lane),
      .o_count      (buf_count),
      .o_inst       (o_inst),
      .o_inst_valid (o_inst_valid),
      .i_inst_ready (i_inst_ready)
  );

`ifndef SYNTHESIS
  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (checks_off) i_block[1].valid |-> i_block[0].valid)
  else $error("fetch block 1 valid without block 0");

  for (genvar k = 0; k < 2; k++) begin : g_assert
    a_half_valid_prefix :
    assert property (@(posedge i_clk) disable iff (checks_off)
        i_block[k].valid |-> (i_block[k].half_valid[0] &&
        ((i_block[k].half_valid & (i_block[k].half_valid + 1'b1)) == '0)))
    else $error("half_valid of block %0d is not a prefix", k);

    a_read_index :
    assert property (@(posedge i_clk) disable iff (checks_off)
        (i_block[k].valid && !pred_wait[k]) |-> (rd_idx_r[k] == i_block[k].ftq))
    else
      $error(
          "FTQ read of block %0d at %0d.%0d, fetched %0d.%0d",
          k,
          rd_idx_r[k].entry,
          rd_idx_r[k].pos,
          i_block[k].ftq.entry,
          i_block[k].ftq.pos
      );

    a_pred_start :
    assert property (@(posedge i_clk) disable iff (checks_off)
        (a2_valid_r[k] && pred[k].valid) |-> (pred[k].start == a2_r[k].start))
    else
      $error(
          "FTQ prediction of block %0d names start %h, fetched %h", k, pred[k].start, a2_r[k].start
      );

    a_exit_in_block :
    assert property (@(posedge i_clk) disable iff (checks_off)
        (write[k] && pred[k].exit_valid) |-> (pred[k].exit_slot <= a2_r[k].last))
    else $error("predicted exit slot past the fetched slots of block %0d", k);

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (checks_off) write[k] |-> (count[k] <= room[k]))
    else $error("block %0d keeps more instructions than it had room for", k);

    a_uncut_count :
    assert property (@(posedge i_clk) disable iff (checks_off)
        (write[k] && !cut[k]) |-> (count[k] == count_whole[k]))
    else $error("uncut block %0d keeps a count other than its whole count", k);
  end

  a_early_carry :
  assert property (@(posedge i_clk) disable iff (checks_off)
      (a2_valid_r[0] && !pred_wait[0]) |-> (pend[0] == fall_straddle))
  else $error("block 0 carry from the register differs from the check");

  a_lane_offset :
  assert property (@(posedge i_clk) disable iff (checks_off)
      (write[1] && a2_valid_r[0]) |-> (lane_offset == count_whole[0]))
  else $error("block 1 lanes placed at %0d behind %0d of block 0", lane_offset, count_whole[0]);

  a_write_limit :
  assert property (@(posedge i_clk) disable iff (checks_off)
      {1'b0, write_count0} + {1'b0, write_count1} <= (COUNT_W + 1)'(SLOTS))
  else $error("more than %0d instructions written in one cycle", SLOTS);

  a_redirect_legal :
  assert property (@(posedge i_clk) disable iff (checks_off)
      o_redirect.valid |-> ((o_redirect.clear_slots <= 2'd2) &&
      (o_redirect.refetch ? (!o_redirect.taken && (o_redirect.ras_op == RAS_NONE) &&
      (o_redirect.target[0] == 1'b0)) : (o_redirect.clear_slots == 2'd0))))
  else $error("illegal align redirect");

  a_redirect_pulse :
  assert property (@(posedge i_clk) disable iff (checks_off) o_redirect.valid |=> !o_redirect.valid)
  else $error("align redirect held for two cycles");

  a_halt_quiet :
  assert property (@(posedge i_clk) disable iff (checks_off) halt_r |-> (write == 2'b00))
  else $error("instructions written while fetch is stopped");
`endif

endmodule
