// A2 for one block: trim at the exit, misfetch checks, lanes and actual slot contents
// Given the parse chosen by the carry from the previous block, we compare the instructions with
// the prediction read from the FTQ. The oldest of an unpredicted direct jump, a faulted
// instruction, a fence.i, a false exit, or a conditional or stack mismatch decides where the
// block is cut and which redirect, if any, it raises.
module lk_align_check
  import lk_pkg::*;
  import lk_align_pkg::*;
(
    input  a1_block_t                   i_block,
    input  logic                        i_carry,
    input  ftq_pred_t                   i_pred,
    output logic          [COUNT_W-1:0] o_count,
    output logic          [COUNT_W-1:0] o_count_whole,
    output inst_t         [  SLOTS-1:0] o_lane,
    output int_redirect_t               o_redirect,
    output logic                        o_stop,
    output logic                        o_fence_i,
    output logic                        o_pend,
    output align_actual_t               o_actual
);

  parse_t                                   parse;
  pc_t     [    2**CAND_W-1:0]              addr;
  cand_t   [    2**CAND_W-1:0]              cand;
  logic    [2**SLOT_CNT_W-1:0][COUNT_W-1:0] count_le;
  slot_t                                    exit_slot;
  logic                                     exit_valid;
  slot_t                                    last;

  logic    [        SLOTS-1:0]              before_exit;
  logic    [        SLOTS-1:0]              jump;
  logic    [        SLOTS-1:0]              mismatch;
  logic                                     jump_any;
  slot_t                                    jump_slot;
  pc_t                                      jump_target;
  logic    [       CAND_W-1:0]              fault_first;
  logic                                     fault_hit;
  logic                                     jump_win;
  logic                                     fault_win;
  logic    [       CAND_W-1:0]              fence_first;
  logic                                     fence_hit;
  logic                                     fence_win;
  logic                                     false_exit;
  logic                                     mismatch_win;
  logic    [       CAND_W-1:0]              holder;
  logic                                     holder_len32;
  logic    [       CAND_W-1:0]              holder_last;
  slot_t                                    holder_slot;
  ras_op_e                                  exit_op;
  logic                                     exit_taken;
  logic                                     exit_sound;
  logic    [      COUNT_W-1:0]              exit_lane;
  logic    [      COUNT_W-1:0]              jump_lane;
  logic    [        SLOTS-1:0]              lane_jump;
  slot_t                                    taken_slot;
  pc_t                                      taken_target;
  logic                                     unused_fields;
  logic    [   SLOT_CNT_W-1:0]              keep_bound;
  logic    [   SLOT_CNT_W-1:0]              known_bound;
  logic    [        SLOTS-1:0][ CAND_W-1:0] lane_cand;
  cand_t   [        SLOTS-1:0]              lane_info;
  logic    [        SLOTS-1:0][ CAND_W-1:0] lane_next;
  logic    [        SLOTS-1:0]              lane_exit;

  assign parse = i_block.parse[i_carry];

  // Index spaces padded to powers of two, past the ends never read
  always_comb begin
    cand = '0;
    cand[CANDS-1:0] = i_block.cand;
    count_le = '0;
    count_le[SLOTS-1:0] = parse.count_le;
  end
  assign exit_valid = i_pred.exit_valid;
  assign exit_slot = i_pred.exit_slot;
  assign last = i_block.last;

  always_comb begin
    addr = '0;
    for (int k = 0; k < ADDRS; k++) begin
      addr[k] = i_block.start + PC_W'(2 * k - 2);
    end
  end

  // Unpredicted direct jumps and conditional differences before the exit
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      before_exit[j] = !exit_valid || (slot_t'(j) < exit_slot);
      jump[j] = before_exit[j] && parse.ends[j] && (parse.types[j] inside {SLOT_JUMP, SLOT_CALL});
      mismatch[j] = before_exit[j] && (slot_t'(j) <= last) &&
          (is_cond(parse.types[j]) != is_cond(i_pred.types[j]));
    end
  end

  always_comb begin
    jump_any  = 1'b0;
    jump_slot = '0;
    for (int j = SLOTS - 1; j >= 0; j--) begin
      if (jump[j]) begin
        jump_any  = 1'b1;
        jump_slot = slot_t'(j);
      end
    end
  end

  assign jump_target = cand[parse.end_cand[jump_slot]].target;

  // The candidate index of a faulted instruction is one more than its first slot, zero when
  // stitched, so it orders it against slots directly
  assign fault_first = parse.fault_cand;
  assign fault_hit = parse.fault && (!exit_valid || (fault_first <= CAND_W'(exit_slot) + 1'b1));

  // Nothing behind a fence.i is looked at, because the back end redirects after it and the cache
  // it would come from is invalidated. The candidate index is the fence.i's last slot, and it must
  // end by the exit slot, or the cut would keep more lanes than the block was given room for.
  assign fence_first = parse.fence_i_cand;
  assign fence_hit = parse.fence_i && (!exit_valid || (fence_first <= CAND_W'(exit_slot)));

  assign jump_win = jump_any && (!fault_hit || (CAND_W'(jump_slot) + 1'b1 < fault_first)) &&
      (!fence_hit || (CAND_W'(jump_slot) + 1'b1 < fence_first));
  assign fault_win = !jump_win && fault_hit && (!fence_hit || (fault_first < fence_first));
  assign fence_win = !jump_win && !fault_win && fence_hit;

  // Instruction holding the exit slot
  assign holder = parse.holds[exit_slot];
  assign holder_len32 = cand[holder].len32;
  assign holder_last = holder + CAND_W'(holder_len32) - 1'b1;
  assign holder_slot = (holder_last > CAND_W'(last)) ? last : holder_last[SLOT_W-1:0];
  assign exit_op = slot_ras_op(parse.types[exit_slot]);

  assign exit_sound = exit_valid && parse.ends[exit_slot] && (parse.types[exit_slot] != SLOT_NONE);
  assign false_exit = !jump_win && !fault_hit && !fence_hit && exit_valid && !exit_sound;
  assign mismatch_win = !jump_win && !fault_hit && !fence_hit && !false_exit &&
      ((|mismatch) || (exit_valid && (exit_op != i_pred.ras_op)));

  // Cut point, as the number of slots up to the last kept instruction's last halfword
  always_comb begin
    if (jump_win) begin
      keep_bound = SLOT_CNT_W'(jump_slot) + 1'b1;
    end else if (fault_win) begin
      keep_bound = fault_first + SLOT_CNT_W'(cand[fault_first].len32);
    end else if (fence_win) begin
      keep_bound = fence_first + 1'b1;
    end else if (false_exit) begin
      keep_bound = (holder == '0) ? '0 : holder - 1'b1;
    end else if (exit_valid) begin
      keep_bound = SLOT_CNT_W'(exit_slot) + 1'b1;
    end else begin
      keep_bound = SLOT_CNT_W'(last) + 1'b1;
    end
  end

  assign o_count = (keep_bound == '0) ? '0 : count_le[keep_bound-1'b1];

  assign exit_taken = jump_win || (!fault_hit && !fence_hit && !false_exit && exit_valid);
  assign taken_slot = jump_win ? jump_slot : exit_slot;
  assign taken_target = cand[parse.end_cand[taken_slot]].target;

  // Lanes in program order. They do not wait for the cut: only the count does. The lanes of an
  // unpredicted jump and of a sound predicted exit are both marked, and whichever lies past the
  // cut is never counted.
  assign exit_lane = count_le[exit_slot] - 1'b1;
  assign jump_lane = count_le[jump_slot] - 1'b1;
  assign o_count_whole = exit_valid ? count_le[exit_slot] : count_le[last];

  always_comb begin
    for (int lane = 0; lane < SLOTS; lane++) begin
      lane_cand[lane] = parse.lane_cand[lane];
      lane_info[lane] = cand[lane_cand[lane]];
      lane_next[lane] = lane_cand[lane] + CAND_W'(lane_info[lane].len32) + 1'b1;
      lane_jump[lane] = jump_any && (COUNT_W'(lane) == jump_lane);
      lane_exit[lane] = lane_jump[lane] || (exit_sound && (COUNT_W'(lane) == exit_lane));
    end
  end

  always_comb begin
    for (int lane = 0; lane < SLOTS; lane++) begin
      o_lane[lane].pc  = addr[lane_cand[lane]];
      o_lane[lane].rvc = !lane_info[lane].len32;
      if (lane_cand[lane] == '0) begin
        o_lane[lane].raw = {i_block.half[0], i_block.first_half};
      end else begin
        o_lane[lane].raw = {
          lane_info[lane].len32 ? i_block.half[lane_cand[lane][SLOT_W-1:0]] : 16'h0000,
          i_block.half[SLOT_W'(lane_cand[lane]-1'b1)]
        };
      end
      o_lane[lane].ftq = i_block.ftq;
      o_lane[lane].slot = SLOT_W'(lane_cand[lane] + CAND_W'(lane_info[lane].len32) - 1'b1);
      o_lane[lane].is_exit = lane_exit[lane];
      if (lane_jump[lane]) begin
        o_lane[lane].pred_next = jump_target;
      end else if (lane_exit[lane]) begin
        o_lane[lane].pred_next = i_pred.next;
      end else begin
        o_lane[lane].pred_next = addr[lane_next[lane]];
      end
      o_lane[lane].exc = lane_info[lane].exc;
    end
  end

  // Redirect
  always_comb begin
    o_redirect = '0;
    o_redirect.ftq = i_block.ftq;
    o_redirect.valid = jump_win || false_exit || mismatch_win;
    if (jump_win) begin
      o_redirect.slot   = jump_slot;
      o_redirect.taken  = 1'b1;
      o_redirect.ras_op = slot_ras_op(parse.types[jump_slot]);
      o_redirect.target = jump_target;
    end else if (false_exit) begin
      o_redirect.slot = holder_slot;
      o_redirect.refetch = 1'b1;
      o_redirect.clear_slots = holder_len32 ? 2'd2 : 2'd1;
      o_redirect.target = addr[holder];
    end else if (exit_valid) begin
      o_redirect.slot   = exit_slot;
      o_redirect.taken  = 1'b1;
      o_redirect.ras_op = exit_op;
      o_redirect.target = i_pred.next;
    end else if (parse.straddle) begin
      o_redirect.slot = last;
      o_redirect.refetch = 1'b1;
      o_redirect.target = addr[last+1];
    end else begin
      o_redirect.slot   = last;
      o_redirect.target = addr[last+2];
    end
  end

  assign o_stop = fault_win || fence_win;
  assign o_fence_i = fence_win;
  assign unused_fields = ^{i_block.contig, i_block.pred, i_block.need, i_pred.valid, i_pred.start,
                           i_pred.nslots};
  assign o_pend = !exit_valid && parse.straddle;

  // Actual slot contents. A false exit also makes the slots of the instruction holding it known,
  // so the update clears the false type.
  always_comb begin
    if (jump_win) begin
      known_bound = SLOT_CNT_W'(jump_slot) + 1'b1;
    end else if (fault_win) begin
      known_bound = (fault_first == '0) ? '0 : fault_first - 1'b1;
    end else if (fence_win) begin
      known_bound = fence_first + 1'b1;
    end else if (false_exit) begin
      known_bound = SLOT_CNT_W'(holder_slot) + 1'b1;
    end else if (exit_valid) begin
      known_bound = SLOT_CNT_W'(exit_slot) + 1'b1;
    end else begin
      known_bound = SLOT_CNT_W'(last) + 1'b1;
    end
  end

  always_comb begin
    o_actual = '0;
    o_actual.ftq = i_block.ftq;
    for (int j = 0; j < SLOTS; j++) begin
      o_actual.known[j] = (SLOT_CNT_W'(j) < known_bound);
      if (o_actual.known[j] && parse.ends[j]) begin
        o_actual.types[j]   = parse.types[j];
        o_actual.offsets[j] = cand[parse.end_cand[j]].target[1+:NEAR_OFF_W];
      end else begin
        o_actual.types[j] = SLOT_NONE;
      end
    end
    if (exit_taken && (parse.types[taken_slot] inside {SLOT_JUMP, SLOT_CALL, SLOT_COND_LONG})) begin
      o_actual.long_valid  = 1'b1;
      o_actual.long_target = taken_target;
      o_actual.long_slot   = taken_slot;
    end
  end

endmodule
