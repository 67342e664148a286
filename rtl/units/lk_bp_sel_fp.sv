// Full prediction of one block in P2, with the block its select entry picks
// after it and the alternate outcome of its last conditional.
// The exit is the lowest taken slot, and every value that depends on it (next
// start, claim match, the selected block, the alternate) is picked from ready
// candidates by the one-hot exit. Line sums for the near targets and for the
// selected block come from lines formed in P1, so no add follows the exit.
module lk_bp_sel_fp
  import lk_pkg::*;
#(
    parameter int CLAIMS = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_valid,
    input  pc_t                                         i_start,
    input  logic        [          1:0]                 i_clear_slots,
    input  logic        [    SLOTS-1:0]                 i_slot_ok,
    input  logic                                        i_pred_enable,
    input  btb_result_t                                 i_btb,
    input  line_t       [          3:0]                 i_lines_ext,
    input  logic        [    SLOTS-1:0]                 i_taken,
    input  ind_result_t                                 i_ind,
    input  pc_t                                         i_ras_top,
    input  pc_t                                         i_ras_below,
    input  pc_t                                         i_ras_c2,
    input  pc_t                                         i_claim_second,
    input  logic        [   LINE_W-4:0]                 i_claim_hi_inc,
    input  logic        [   LINE_W-4:0]                 i_claim_hi_dec,
    input  logic                                        i_ras_top_match,
    input  logic                                        i_ras_below_match,
    input  logic                                        i_ras_c2_match,
    input  sel_entry_t                                  i_sel,
    input  logic        [SEL_EXITS-1:0]                 i_sel_match,
    input  logic                                        i_dual_enable,
    input  pc_t         [   CLAIMS-1:0]                 i_claim_start,
    input  hist_upd_t   [   CLAIMS-1:0]                 i_claim_upd,
    output slot_type_e  [    SLOTS-1:0]                 o_types,
    output logic                                        o_exit_valid,
    output slot_t                                       o_exit_slot,
    output pc_t                                         o_next,
    output hist_upd_t                                   o_upd,
    output ras_op_e                                     o_ras_op,
    output pc_t                                         o_ret_addr,
    output logic        [    SLOTS-1:0]                 o_exit_hot,
    output logic        [    SLOTS-1:0][LINE_OFF_W-1:0] o_slot_ret_low,
    output logic        [    SLOTS-1:0]                 o_slot_ret_up,
    output pc_t                                         o_ras_after,
    output logic        [   CLAIMS-1:0]                 o_claim_match,
    output sel_entry_t                                  o_code,
    output logic                                        o_c2_valid,
    output pc_t                                         o_c2,
    output logic                                        o_c2_match,
    output logic                                        o_ret_match,
    output alt_t                                        o_alt
);

  localparam int LINES = 5;
  localparam int EXT_LINES = 9;
  localparam int LINE_IDX_W = 3;
  localparam int LOW_W = 6;
  localparam int HI_W = PC_W - 5;

  // Lines L-2 to L+6 around the start line L: the target array gives L-1 to
  // L+3, P1 adds the rest
  line_t [EXT_LINES-1:0] lines;

  always_comb begin
    lines[0] = i_lines_ext[0];
    for (int j = 0; j < LINES; j++) lines[j+1] = i_btb.lines[j];
    for (int j = 0; j < 3; j++) lines[LINES+1+j] = i_lines_ext[1+j];
  end

  // Per-slot classes. The enable (predictor on, target array hit) is applied
  // after the priority and the counts, because it arrives with the types.
  logic enable;
  slot_type_e [SLOTS-1:0] types;
  logic [SLOTS-1:0] cond_raw;
  logic [SLOTS-1:0] taken_raw;
  logic [SLOTS-1:0] cond;
  logic [SLOTS-1:0] taken;
  logic [SLOTS-1:0] is_near;
  logic [SLOTS-1:0] is_long;
  logic [SLOTS-1:0] is_ret;
  logic [SLOTS-1:0] is_ind;
  logic [SLOTS-1:0] is_push;
  logic [SLOTS-1:0] is_pop;
  logic [SLOTS-1:0] is_pop_push;
  logic [SLOTS-1:0] upper_line;
  logic [SLOTS-1:0][LINE_IDX_W-1:0] line_idx;
  logic [SLOTS-1:0][SLOT_CNT_W-1:0] cond_below;
  logic [SLOT_CNT_W-1:0] cond_total;

  assign enable = i_pred_enable && i_btb.hit;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [LINE_IDX_W-1:0] base;

      types[i] = i_slot_ok[i] ? i_btb.types[i] : SLOT_NONE;
      o_types[i] = enable ? types[i] : SLOT_NONE;

      cond_raw[i] = is_cond(types[i]);
      taken_raw[i] = is_uncond(types[i]) || (cond_raw[i] && i_taken[i]);
      cond[i] = enable && cond_raw[i];
      taken[i] = enable && taken_raw[i];
      is_near[i] = types[i] inside {SLOT_COND_PREV, SLOT_COND_SAME, SLOT_COND_NEXT,
                                    SLOT_COND_NEXT2};
      is_long[i] = types[i] inside {SLOT_CALL, SLOT_JUMP, SLOT_COND_LONG};
      is_ret[i] = types[i] inside {SLOT_RET, SLOT_CORET};
      is_ind[i] = types[i] inside {SLOT_ICALL, SLOT_IJUMP};
      is_push[i] = types[i] inside {SLOT_CALL, SLOT_ICALL};
      is_pop[i] = types[i] == SLOT_RET;
      is_pop_push[i] = types[i] == SLOT_CORET;

      // Line of the slot's halfword plus the class delta
      upper_line[i] = (i_btb.line_cross != '0) && (SLOT_W'(i) >= i_btb.line_cross);
      base = upper_line[i] ? 3'd2 : 3'd1;
      unique case (types[i])
        SLOT_COND_PREV: line_idx[i] = base - 3'd1;
        SLOT_COND_NEXT: line_idx[i] = base + 3'd1;
        SLOT_COND_NEXT2: line_idx[i] = base + 3'd2;
        default: line_idx[i] = base;
      endcase
    end
  end

  // Line index as a one-hot select
  logic [SLOTS-1:0][LINES-1:0] line_select;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < LINES; j++) begin
        line_select[i][j] = is_near[i] && (line_idx[i] == LINE_IDX_W'(j));
      end
    end
  end

  // Conditionals below each slot, as a prefix sum in four steps of small adds
  always_comb begin
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] sum;
    for (int i = 0; i < SLOTS; i++) sum[i] = SLOT_CNT_W'(cond_raw[i]);
    for (int step = 1; step < SLOTS; step = step * 2) begin
      for (int i = SLOTS - 1; i >= step; i--) sum[i] = sum[i] + sum[i-step];
    end
    cond_below[0] = '0;
    for (int i = 1; i < SLOTS; i++) cond_below[i] = enable ? sum[i-1] : '0;
    cond_total = enable ? sum[SLOTS-1] : '0;
  end

  // Return address of every slot: the start's upper bits or their increment,
  // which the fall-through already holds
  logic [HI_W-1:0] start_hi;
  logic [HI_W-1:0] start_hi_inc;
  logic [SLOTS-1:0][LOW_W-1:0] ret_low;
  pc_t [SLOTS-1:0] slot_ret;
  logic [SLOTS-1:0] ret_carry;

  assign start_hi = i_start[PC_W-1:5];
  assign start_hi_inc = i_btb.fall_through[PC_W-1:5];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      ret_low[i]   = LOW_W'(i_start[4:0]) + LOW_W'(2 * (i + 1));
      slot_ret[i]  = {ret_low[i][5] ? start_hi_inc : start_hi, ret_low[i][4:0]};
      ret_carry[i] = ret_low[i][5];
    end
  end

  // Candidate targets of every slot class
  pc_t [SLOTS-1:0] near_target;
  pc_t ind_target;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      line_t line;
      line = '0;
      for (int j = 0; j < LINES; j++) begin
        line = line | ({LINE_W{line_select[i][j]}} & i_btb.lines[j]);
      end
      near_target[i] = {line, i_btb.offsets[i], 1'b0};
    end
  end

  assign ind_target = i_ind.hit ? i_ind.target : i_btb.long_target;

  // Exit priority
  logic [SLOTS-1:0] exit_hot;
  logic             sel_near;
  logic             sel_long;
  logic             sel_ret;
  logic             sel_ind;
  logic             sel_fall;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      exit_hot[i] = enable && taken_raw[i] && !(|(taken_raw & SLOTS'((1 << i) - 1)));
    end
  end

  assign o_exit_valid = enable && |taken_raw;
  assign sel_near = |(exit_hot & is_near);
  assign sel_long = |(exit_hot & is_long);
  assign sel_ret = |(exit_hot & is_ret);
  assign sel_ind = |(exit_hot & is_ind);
  assign sel_fall = !o_exit_valid;

  // Exit slot, near line and offset, counts
  logic [LINES-1:0] line_hot;
  logic [NEAR_OFF_W-1:0] exit_offset;
  logic [SLOT_CNT_W-1:0] exit_cond_below;
  slot_t exit_slot_taken;
  pc_t exit_ret;
  pc_t exit_near;

  always_comb begin
    line_hot = '0;
    exit_offset = '0;
    exit_cond_below = '0;
    exit_slot_taken = '0;
    exit_ret = '0;
    exit_near = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (exit_hot[i]) begin
        exit_offset = exit_offset | i_btb.offsets[i];
        exit_cond_below = exit_cond_below | cond_below[i];
        exit_slot_taken = exit_slot_taken | SLOT_W'(i);
        exit_ret = exit_ret | slot_ret[i];
        exit_near = exit_near | near_target[i];
        line_hot = line_hot | line_select[i];
      end
    end
  end

  assign o_next = ({PC_W{sel_near}} & exit_near) |
      ({PC_W{sel_long}} & i_btb.long_target) |
      ({PC_W{sel_ret}} & i_ras_top) |
      ({PC_W{sel_ind}} & ind_target) |
      ({PC_W{sel_fall}} & i_btb.fall_through);

  // Select entry hit at the exit. P1 compared the tag for every exit term, so each slot and the
  // fall-through pick their hit from the counts beside the priority, and the exit picks one.
  logic [SLOTS-1:0] slot_sel_hit;
  logic fall_sel_hit;
  logic sel_hit;

  always_comb begin
    hist_upd_t exit_upd;
    for (int i = 0; i < SLOTS; i++) begin
      exit_upd.nt_count = cond_below[i];
      exit_upd.taken = 1'b1;
      slot_sel_hit[i] = i_sel_match[sel_exit_of(exit_upd)];
    end
    exit_upd.nt_count = cond_total;
    exit_upd.taken = 1'b0;
    fall_sel_hit = i_sel_match[sel_exit_of(exit_upd)];
  end

  assign sel_hit = (sel_fall && fall_sel_hit) || (|(exit_hot & slot_sel_hit));

  assign o_exit_slot = o_exit_valid ? exit_slot_taken : SLOT_W'(i_btb.nslots - SLOT_CNT_W'(1));
  assign o_upd.nt_count = o_exit_valid ? exit_cond_below : cond_total;
  assign o_upd.taken = o_exit_valid;

  // Stack action of the exit and the stack top after it
  always_comb begin
    o_ras_op = RAS_NONE;
    if (|(exit_hot & is_push)) o_ras_op = RAS_PUSH;
    if (|(exit_hot & is_pop)) o_ras_op = RAS_POP;
    if (|(exit_hot & is_pop_push)) o_ras_op = RAS_POP_PUSH;
  end

  assign o_ret_addr = exit_ret;
  // Return address of every slot for the block after a return in block 1
  assign o_exit_hot = exit_hot;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      o_slot_ret_low[i] = slot_ret[i][LINE_OFF_W-1:0];
      o_slot_ret_up[i]  = i_start[5] && ret_carry[i];
    end
  end

  always_comb begin
    unique case (o_ras_op)
      RAS_PUSH, RAS_POP_PUSH: o_ras_after = exit_ret;
      RAS_POP: o_ras_after = i_ras_below;
      default: o_ras_after = i_ras_top;
    endcase
  end

  // Claims compared with every candidate
  for (genvar c = 0; c < CLAIMS; c++) begin : g_claim
    logic [LINES-1:0] claim_line_eq;
    logic [SLOTS-1:0] slot_match;
    logic             claim_long_eq;
    logic             claim_ras_eq;
    logic             claim_ind_eq;
    logic             claim_fall_eq;
    logic             claim_fall_upd_eq;

    always_comb begin
      for (int j = 0; j < LINES; j++) begin
        claim_line_eq[j] = i_btb.lines[j] == i_claim_start[c][PC_W-1:LINE_OFF_W];
      end
    end

    assign claim_long_eq = i_btb.long_target == i_claim_start[c];
    assign claim_ras_eq = i_ras_top == i_claim_start[c];
    assign claim_ind_eq = i_ind.hit ? (i_ind.target == i_claim_start[c]) : claim_long_eq;
    assign claim_fall_eq = i_btb.fall_through == i_claim_start[c];
    assign claim_fall_upd_eq = !i_claim_upd[c].taken && (i_claim_upd[c].nt_count == cond_total);

    always_comb begin
      for (int i = 0; i < SLOTS; i++) begin
        logic target_eq;
        logic near_eq;
        near_eq = |(line_select[i] & claim_line_eq) && !i_claim_start[c][0] &&
            (i_btb.offsets[i] == i_claim_start[c][LINE_OFF_W-1:1]);
        target_eq = (is_near[i] && near_eq) || (is_long[i] && claim_long_eq) ||
            (is_ret[i] && claim_ras_eq) || (is_ind[i] && claim_ind_eq);
        slot_match[i] = target_eq && i_claim_upd[c].taken &&
            (i_claim_upd[c].nt_count == cond_below[i]);
      end
    end

    assign o_claim_match[c] = |(exit_hot & slot_match) ||
        (sel_fall && claim_fall_eq && claim_fall_upd_eq);
  end

  // Select code of every slot as an exit. An indirect exit gives no second
  // block: a switch dispatch has no one target to select after it.
  sel_entry_t [SLOTS-1:0] slot_code;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_code[i] = '0;
      slot_code[i].valid = 1'b1;
      slot_code[i].upd.nt_count = cond_below[i];
      slot_code[i].upd.taken = 1'b1;
      unique case (types[i])
        SLOT_COND_PREV: slot_code[i].code = SEL_PREV;
        SLOT_COND_SAME: slot_code[i].code = SEL_SAME;
        SLOT_COND_NEXT: slot_code[i].code = SEL_NEXT;
        SLOT_COND_NEXT2: slot_code[i].code = SEL_NEXT2;
        SLOT_RET, SLOT_CORET: slot_code[i].code = SEL_RAS;
        default: slot_code[i].code = SEL_LONG;
      endcase
      if (is_near[i]) begin
        slot_code[i].line   = upper_line[i];
        slot_code[i].offset = i_btb.offsets[i];
      end
      if (is_ind[i]) slot_code[i] = '0;
    end
  end

  sel_entry_t fall_code;

  always_comb begin
    fall_code = '0;
    fall_code.valid = 1'b1;
    fall_code.code = SEL_FALL;
    fall_code.upd.nt_count = cond_total;
  end

  always_comb begin
    o_code = sel_fall ? fall_code : '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (exit_hot[i]) o_code = o_code | slot_code[i];
    end
  end

  // Return address of the exit against the L0's second block
  logic [HI_W-1:0] claim_hi;
  logic [SLOTS-1:0] slot_ret_match;
  logic ras_after_match;

  assign claim_hi = i_claim_second[PC_W-1:5];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_ret_match[i] = (ret_carry[i] ? (claim_hi == start_hi_inc) : (claim_hi == start_hi)) &&
          (i_claim_second[4:0] == ret_low[i][4:0]);
    end
  end

  assign o_ret_match = |(exit_hot & slot_ret_match);

  always_comb begin
    unique case (o_ras_op)
      RAS_PUSH, RAS_POP_PUSH: ras_after_match = o_ret_match;
      RAS_POP: ras_after_match = i_ras_below_match;
      default: ras_after_match = i_ras_top_match;
    endcase
  end

  // Block selected after the next one
  lk_bp_sel_pick u_pick (
      .i_sel            (i_sel),
      .i_sel_hit        (sel_hit),
      .i_btb_hit        (i_btb.hit),
      .i_offsets        (i_btb.offsets),
      .i_long_target    (i_btb.long_target),
      .i_second_target  (i_btb.second_target),
      .i_fall_through   (i_btb.fall_through),
      .i_lines          (lines),
      .i_line_idx       (line_idx),
      .i_exit_hot       (exit_hot),
      .i_is_near        (is_near),
      .i_exit_near      (sel_near),
      .i_exit_long      (sel_long),
      .i_exit_ret       (sel_ret),
      .i_exit_ind       (sel_ind),
      .i_fall           (sel_fall),
      .i_ind_target     (ind_target),
      .i_ras_after      (o_ras_after),
      .i_ras_after_match(ras_after_match),
      .i_ras_c2         (i_ras_c2),
      .i_ras_c2_match   (i_ras_c2_match),
      .i_claim_second   (i_claim_second),
      .i_claim_hi_inc   (i_claim_hi_inc),
      .i_claim_hi_dec   (i_claim_hi_dec),
      .i_dual_enable    (i_dual_enable),
      .o_c2             (o_c2),
      .o_c2_match       (o_c2_match),
      .o_c2_valid       (o_c2_valid)
  );

  // Alternate outcome: the highest conditional at or below the exit
  logic [SLOTS-1:0] upto_exit;
  logic [SLOTS-1:0] alt_cand;
  logic [SLOTS-1:0] alt_hot;
  logic [SLOTS-1:0] after_hot;
  logic [SLOTS-1:0] later_taken;

  assign upto_exit = o_exit_valid ? (exit_hot | (exit_hot - SLOTS'(1))) : '1;
  assign alt_cand  = cond & upto_exit;

  always_comb begin
    alt_hot = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (alt_cand[i]) alt_hot = SLOTS'(1) << i;
    end
  end

  // Exit of the block when its conditional exit turns not taken
  assign later_taken = taken & ~exit_hot;
  assign after_hot   = later_taken & ~(later_taken - SLOTS'(1));

  // Target of a one-hot slot
  function automatic pc_t slot_target(logic [SLOTS-1:0] hot, pc_t [SLOTS-1:0] near,
                                      logic [SLOTS-1:0] near_mask, logic [SLOTS-1:0] long_mask,
                                      logic [SLOTS-1:0] ret_mask, logic [SLOTS-1:0] ind_mask,
                                      pc_t long_target, pc_t ras_top, pc_t ind_pc);
    pc_t target;
    target = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (hot[i] && near_mask[i]) target = target | near[i];
    end
    if (|(hot & long_mask)) target = target | long_target;
    if (|(hot & ret_mask)) target = target | ras_top;
    if (|(hot & ind_mask)) target = target | ind_pc;
    return target;
  endfunction

  pc_t                         alt_target;
  pc_t                         after_target;
  sel_entry_t                  alt_code;
  sel_entry_t                  after_code;
  logic       [SLOT_CNT_W-1:0] alt_cond_below;
  slot_t                       alt_slot;
  pc_t                         alt_ret;
  logic                        alt_was_taken;

  assign alt_target = slot_target(
      alt_hot,
      near_target,
      is_near,
      is_long,
      is_ret,
      is_ind,
      i_btb.long_target,
      i_ras_top,
      ind_target
  );
  assign after_target = slot_target(
      after_hot,
      near_target,
      is_near,
      is_long,
      is_ret,
      is_ind,
      i_btb.long_target,
      i_ras_top,
      ind_target
  );

  always_comb begin
    alt_code = '0;
    after_code = (after_hot == '0) ? fall_code : '0;
    alt_cond_below = '0;
    alt_slot = '0;
    alt_ret = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (alt_hot[i]) begin
        alt_code = alt_code | slot_code[i];
        alt_cond_below = alt_cond_below | cond_below[i];
        alt_slot = alt_slot | SLOT_W'(i);
        alt_ret = alt_ret | slot_ret[i];
      end
      if (after_hot[i]) after_code = after_code | slot_code[i];
    end
  end

  assign alt_was_taken = |(alt_hot & taken);

  always_comb begin
    o_alt = '0;
    o_alt.valid = alt_cand != '0;
    o_alt.slot = alt_slot;
    o_alt.taken = !alt_was_taken;
    o_alt.cut_upd.nt_count = alt_cond_below + SLOT_CNT_W'(alt_was_taken);
    o_alt.cut_upd.taken = !alt_was_taken;
    if (alt_was_taken) begin
      o_alt.cut_next  = alt_ret;
      o_alt.repl      = after_code;
      o_alt.repl_next = (after_hot == '0) ? i_btb.fall_through : after_target;
    end else begin
      o_alt.cut_next  = alt_target;
      o_alt.repl      = alt_code;
      o_alt.repl_next = alt_target;
    end
    if (!o_alt.valid) o_alt = '0;
  end

  // Way and update go to the FTQ and the pair check, not here
  logic unused_fields;
  assign unused_fields = ^{i_btb.way, i_btb.long_slot};

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_exit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid |-> $onehot0(
      exit_hot
  ))
  else $error("lk_bp_sel_fp: exit not one-hot");

  a_source_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid |-> $onehot(
      {sel_near, sel_long, sel_ret, sel_ind, sel_fall}
  ))
  else $error("lk_bp_sel_fp: target source not one-hot");

  a_line_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid |-> $onehot0(
      line_hot
  ) && (sel_near == (line_hot != '0)))
  else $error("lk_bp_sel_fp: near line select broken");

  a_exit_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid |-> SLOT_CNT_W'(o_exit_slot) < i_btb.nslots)
  else $error("lk_bp_sel_fp: exit slot %0d at or past nslots %0d", o_exit_slot, i_btb.nslots);

  a_clear_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid |-> i_clear_slots <= 2'd2)
  else $error("lk_bp_sel_fp: clear_slots %0d", i_clear_slots);

  a_ret_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid && o_exit_valid |->
      o_ret_addr == i_start + PC_W'({o_exit_slot, 1'b0}) + PC_W'(2))
  else $error("lk_bp_sel_fp: return address %h", o_ret_addr);

  a_alt_below_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid && o_alt.valid && o_exit_valid |->
      o_alt.slot <= o_exit_slot)
  else $error("lk_bp_sel_fp: alternate slot %0d above exit %0d", o_alt.slot, o_exit_slot);

  // The selected block against the same rule written with plain adds
  function automatic pc_t c2_reference(pc_t next, sel_code_e sel_code, logic sel_line,
                                       logic [NEAR_OFF_W-1:0] sel_offset);
    logic [PAGE_OFF_W-1:1] off;
    line_t line;
    off = next[PAGE_OFF_W-1:1];
    if (sel_code == SEL_FALL) begin
      return (off[PAGE_OFF_W-1:5] != '1) ? next + PC_W'(BLOCK_BYTES) :
          next + PC_W'({SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(off[4:1]), 1'b0});
    end
    line = next[PC_W-1:LINE_OFF_W] + LINE_W'(sel_line);
    unique case (sel_code)
      SEL_PREV:  line = line - LINE_W'(1);
      SEL_NEXT:  line = line + LINE_W'(1);
      SEL_NEXT2: line = line + LINE_W'(2);
      default:   ;
    endcase
    return {line, sel_offset, 1'b0};
  endfunction

  a_c2_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid |-> o_c2_match == (o_c2 == i_claim_second))
  else
    $error(
        "lk_bp_sel_fp: selected block %h against %h: match %0b, code %0d, source %b",
        o_c2,
        i_claim_second,
        o_c2_match,
        i_sel.code,
        {
          sel_near, sel_long, sel_ret, sel_ind, sel_fall
        }
    );

  a_ret_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid && o_exit_valid |->
      o_ret_match == (o_ret_addr == i_claim_second))
  else $error("lk_bp_sel_fp: parallel compare of the return address disagrees");

  a_c2_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid && o_c2_valid &&
      (i_sel.code inside {SEL_FALL, SEL_PREV, SEL_SAME, SEL_NEXT, SEL_NEXT2}) |->
      o_c2 == c2_reference(
      o_next, i_sel.code, i_sel.line, i_sel.offset
  ))
  else $error("lk_bp_sel_fp: selected block %h, next %h code %0d", o_c2, o_next, i_sel.code);

  a_slot_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid |-> i_slot_ok == slot_reference(
      i_btb.nslots, i_clear_slots
  ))
  else $error("lk_bp_sel_fp: slot mask %b for nslots %0d", i_slot_ok, i_btb.nslots);

  function automatic logic [SLOTS-1:0] slot_reference(logic [SLOT_CNT_W-1:0] nslots,
                                                      logic [1:0] clear_slots);
    logic [SLOTS-1:0] mask;
    for (int i = 0; i < SLOTS; i++) begin
      mask[i] = (SLOT_CNT_W'(i) < nslots) && (SLOT_W'(i) >= SLOT_W'(clear_slots));
    end
    return mask;
  endfunction

  for (genvar i = 0; i < SLOTS; i++) begin : g_type_check
    a_type_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid && enable && i_slot_ok[i] |->
        i_btb.types[i] <= SLOT_CORET)
    else $error("lk_bp_sel_fp: illegal type %0d in slot %0d", i_btb.types[i], i);
  end
`endif

endmodule
