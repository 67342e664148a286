// Block selected after the next one (C2) for one block in P2, and its compare
// with the L0's second block. Every source the next start can come from gets
// its own C2 and compare, formed beside the exit priority, so only the exit's
// one-hot select and the select code's override remain after it.
module lk_bp_sel_pick
  import lk_pkg::*;
(
    input  sel_entry_t                              i_sel,
    input  logic                                    i_sel_hit,
    input  logic                                    i_btb_hit,
    input  logic       [ SLOTS-1:0][NEAR_OFF_W-1:0] i_offsets,
    input  pc_t                                     i_long_target,
    input  pc_t                                     i_second_target,
    input  pc_t                                     i_fall_through,
    input  line_t      [       8:0]                 i_lines,
    input  logic       [ SLOTS-1:0][           2:0] i_line_idx,
    input  logic       [ SLOTS-1:0]                 i_exit_hot,
    input  logic       [ SLOTS-1:0]                 i_is_near,
    input  logic                                    i_exit_near,
    input  logic                                    i_exit_long,
    input  logic                                    i_exit_ret,
    input  logic                                    i_exit_ind,
    input  logic                                    i_fall,
    input  pc_t                                     i_ind_target,
    input  pc_t                                     i_ras_after,
    input  logic                                    i_ras_after_match,
    input  pc_t                                     i_ras_c2,
    input  logic                                    i_ras_c2_match,
    input  pc_t                                     i_claim_second,
    input  logic       [LINE_W-4:0]                 i_claim_hi_inc,
    input  logic       [LINE_W-4:0]                 i_claim_hi_dec,
    input  logic                                    i_dual_enable,
    output pc_t                                     o_c2,
    output logic                                    o_c2_match,
    output logic                                    o_c2_valid
);

  localparam int EXT_LINES = 9;
  localparam int LINE_IDX_W = 3;
  localparam int EXT_IDX_W = 4;
  localparam int SOURCES = 3;
  localparam logic [LINE_OFF_W-1:0] LAST_LINE_OFF = '1;

  // Line offset of a near code from the line of the next start, and of a
  // fall-through code from bit 5 of it
  logic sel_is_fall;
  logic sel_is_near;
  logic signed [LINE_IDX_W-1:0] sel_delta;

  assign sel_is_fall = i_sel.code == SEL_FALL;
  assign sel_is_near = i_sel.code inside {SEL_PREV, SEL_SAME, SEL_NEXT, SEL_NEXT2};

  always_comb begin
    unique case (i_sel.code)
      SEL_PREV:  sel_delta = -3'sd1;
      SEL_NEXT:  sel_delta = 3'sd1;
      SEL_NEXT2: sel_delta = 3'sd2;
      default:   sel_delta = 3'sd0;
    endcase
    sel_delta = sel_delta + LINE_IDX_W'(i_sel.line);
  end

  // From a next start held in a register: long target, indirect target and
  // fall-through. The stack's comes from outside, because block 1's stack top
  // depends on block 0's exit.
  pc_t  [SOURCES-1:0] source_next;
  pc_t  [SOURCES-1:0] source_c2;
  logic [SOURCES-1:0] source_c2_match;

  assign source_next = {i_fall_through, i_ind_target, i_long_target};

  for (genvar s = 0; s < SOURCES; s++) begin : g_source_c2
    lk_bp_sel_c2 u_c2 (
        .i_next        (source_next[s]),
        .i_is_fall     (sel_is_fall),
        .i_delta       (sel_delta),
        .i_offset      (i_sel.offset),
        .i_claim       (i_claim_second),
        .i_claim_hi_inc(i_claim_hi_inc),
        .i_claim_hi_dec(i_claim_hi_dec),
        .o_c2          (source_c2[s]),
        .o_match       (source_c2_match[s])
    );
  end

  // From a near exit: the line of the selected block for every slot, as a
  // one-hot over the nine lines, and its low bits. The fall-through of the
  // exit's target lies on the target's line or the next by the offset's upper
  // bit, a near code on the target's line plus delta.
  logic [SLOTS-1:0][ EXT_LINES-1:0] slot_c2_line;
  logic [SLOTS-1:0][LINE_OFF_W-1:0] slot_c2_low;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [EXT_IDX_W-1:0] target_idx;
      logic [EXT_IDX_W-1:0] c2_idx;
      logic upper_half;
      upper_half = i_offsets[i][NEAR_OFF_W-1];
      target_idx = EXT_IDX_W'(i_line_idx[i]) + EXT_IDX_W'(1);
      c2_idx = target_idx + (sel_is_fall ? EXT_IDX_W'(upper_half) : EXT_IDX_W'(sel_delta));
      for (int x = 0; x < EXT_LINES; x++) begin
        slot_c2_line[i][x] = c2_idx == EXT_IDX_W'(x);
      end
      if (!sel_is_fall) begin
        slot_c2_low[i] = {i_sel.offset, 1'b0};
      end else if (upper_half && (i_lines[target_idx][LINE_OFF_W-1:0] == LAST_LINE_OFF)) begin
        slot_c2_low[i] = '0;
      end else begin
        slot_c2_low[i] = {!upper_half, i_offsets[i][NEAR_OFF_W-2:0], 1'b0};
      end
    end
  end

  logic [EXT_LINES-1:0] c2_line_hot;
  logic [LINE_OFF_W-1:0] c2_near_low;
  pc_t c2_near;

  always_comb begin
    line_t line;
    c2_line_hot = '0;
    c2_near_low = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i_exit_hot[i] && i_is_near[i]) begin
        c2_line_hot = c2_line_hot | slot_c2_line[i];
        c2_near_low = c2_near_low | slot_c2_low[i];
      end
    end
    line = '0;
    for (int x = 0; x < EXT_LINES; x++) begin
      line = line | ({LINE_W{c2_line_hot[x]}} & i_lines[x]);
    end
    c2_near = {line, c2_near_low};
  end

  always_comb begin
    o_c2 = ({PC_W{i_exit_near}} & c2_near) |
        ({PC_W{i_exit_long}} & source_c2[0]) |
        ({PC_W{i_exit_ret}} & i_ras_c2) |
        ({PC_W{i_exit_ind}} & source_c2[1]) |
        ({PC_W{i_fall}} & source_c2[2]);
    if (i_sel.code == SEL_LONG) o_c2 = i_second_target;
    if (i_sel.code == SEL_RAS) o_c2 = i_ras_after;
  end

  // Near candidates against the L0's second block, slot by slot
  logic [EXT_LINES-1:0] claim_line_is;
  logic [SLOTS-1:0] slot_c2_match;
  logic near_c2_match;
  logic c2_source_match;

  always_comb begin
    for (int j = 0; j < EXT_LINES; j++) begin
      claim_line_is[j] = i_claim_second[PC_W-1:LINE_OFF_W] == i_lines[j];
    end
    for (int i = 0; i < SLOTS; i++) begin
      slot_c2_match[i] = |(slot_c2_line[i] & claim_line_is) &&
          (i_claim_second[LINE_OFF_W-1:0] == slot_c2_low[i]);
    end
  end

  assign near_c2_match = |(i_exit_hot & i_is_near & slot_c2_match);

  assign c2_source_match = (i_exit_near && near_c2_match) ||
      (i_exit_long && source_c2_match[0]) || (i_exit_ret && i_ras_c2_match) ||
      (i_exit_ind && source_c2_match[1]) || (i_fall && source_c2_match[2]);

  always_comb begin
    unique case (i_sel.code)
      SEL_LONG: o_c2_match = i_claim_second == i_second_target;
      SEL_RAS:  o_c2_match = i_ras_after_match;
      default:  o_c2_match = c2_source_match;
    endcase
  end

  // The entry serves the block only when it is valid and its tag holds the block's exit. No
  // second block after an indirect exit: the entry was chosen before the target was known.
  assign o_c2_valid = i_dual_enable && i_sel_hit && !i_exit_ind &&
      (sel_is_fall || sel_is_near || (i_sel.code == SEL_RAS) ||
      ((i_sel.code == SEL_LONG) && i_btb_hit));

  logic unused_upd;
  assign unused_upd = ^{i_sel.valid, i_sel.upd, i_sel.conf, i_sel.tag};

endmodule
