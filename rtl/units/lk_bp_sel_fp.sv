// Full prediction of one block in P2.
// The exit is the lowest taken slot among the known slots, and its target is
// picked from ready candidates (near line, long target, stack top, indirect
// target) by the one-hot exit. The L0 claim is compared with every candidate in
// parallel with the priority, so only a one-bit select remains after the exit
// is known.
module lk_bp_sel_fp
  import lk_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_valid,
    input  pc_t                     i_start,
    input  logic        [      1:0] i_clear_slots,
    input  logic                    i_pred_enable,
    input  btb_result_t             i_btb,
    input  logic        [SLOTS-1:0] i_taken,
    input  ind_result_t             i_ind,
    input  pc_t                     i_ras_top,
    input  pc_t                     i_claim_start,
    input  hist_upd_t               i_claim_upd,
    output slot_type_e  [SLOTS-1:0] o_types,
    output logic                    o_exit_valid,
    output slot_t                   o_exit_slot,
    output pc_t                     o_next,
    output hist_upd_t               o_upd,
    output ras_op_e                 o_ras_op,
    output pc_t                     o_ret_addr,
    output logic                    o_claim_match
);

  localparam int LINES = 5;
  localparam int LINE_IDX_W = 3;
  localparam int RET_OFF_W = SLOT_CNT_W + 1;

  // Per-slot classes
  logic [SLOTS-1:0] active;
  logic [SLOTS-1:0] cond;
  logic [SLOTS-1:0] taken;
  logic [SLOTS-1:0] is_near;
  logic [SLOTS-1:0] is_long;
  logic [SLOTS-1:0] is_ret;
  logic [SLOTS-1:0] is_ind;
  logic [SLOTS-1:0] is_push;
  logic [SLOTS-1:0] is_pop;
  logic [SLOTS-1:0] is_pop_push;
  logic [SLOTS-1:0][LINE_IDX_W-1:0] line_idx;
  logic [SLOTS-1:0][SLOT_CNT_W-1:0] cond_below;
  logic [SLOT_CNT_W-1:0] cond_total;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [LINE_IDX_W-1:0] base;

      active[i] = i_pred_enable && i_btb.hit && (SLOT_CNT_W'(i) < i_btb.nslots) &&
          (SLOT_W'(i) >= SLOT_W'(i_clear_slots));
      o_types[i] = active[i] ? i_btb.types[i] : SLOT_NONE;

      cond[i] = is_cond(o_types[i]);
      taken[i] = is_uncond(o_types[i]) || (cond[i] && i_taken[i]);
      is_near[i] = o_types[i] inside {SLOT_COND_PREV, SLOT_COND_SAME, SLOT_COND_NEXT,
                                      SLOT_COND_NEXT2};
      is_long[i] = o_types[i] inside {SLOT_CALL, SLOT_JUMP, SLOT_COND_LONG};
      is_ret[i] = o_types[i] inside {SLOT_RET, SLOT_CORET};
      is_ind[i] = o_types[i] inside {SLOT_ICALL, SLOT_IJUMP};
      is_push[i] = o_types[i] inside {SLOT_CALL, SLOT_ICALL};
      is_pop[i] = o_types[i] == SLOT_RET;
      is_pop_push[i] = o_types[i] == SLOT_CORET;

      // Line of the slot's halfword plus the class delta
      base = ((i_btb.line_cross != '0) && (SLOT_W'(i) >= i_btb.line_cross)) ? 3'd2 : 3'd1;
      unique case (o_types[i])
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

  // Not-taken conditionals below each slot
  always_comb begin
    logic [SLOT_CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < SLOTS; i++) begin
      cond_below[i] = count;
      count = count + SLOT_CNT_W'(cond[i]);
    end
    cond_total = count;
  end

  // Exit priority
  logic [SLOTS-1:0] exit_hot;
  logic             sel_near;
  logic             sel_long;
  logic             sel_ret;
  logic             sel_ind;
  logic             sel_fall;

  assign exit_hot = taken & ~(taken - SLOTS'(1));
  assign o_exit_valid = |taken;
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
  logic [RET_OFF_W-1:0] ret_offset;

  always_comb begin
    line_hot = '0;
    exit_offset = '0;
    exit_cond_below = '0;
    exit_slot_taken = '0;
    ret_offset = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (exit_hot[i]) begin
        exit_offset = exit_offset | i_btb.offsets[i];
        exit_cond_below = exit_cond_below | cond_below[i];
        exit_slot_taken = exit_slot_taken | SLOT_W'(i);
        ret_offset = ret_offset | RET_OFF_W'(2 * (i + 1));
      end
      for (int j = 0; j < LINES; j++) begin
        if (exit_hot[i] && line_select[i][j]) begin
          line_hot[j] = 1'b1;
        end
      end
    end
  end

  // Candidate mux
  line_t near_line;
  pc_t   near_target;
  pc_t   ind_target;

  always_comb begin
    near_line = '0;
    for (int j = 0; j < LINES; j++) begin
      near_line = near_line | ({LINE_W{line_hot[j]}} & i_btb.lines[j]);
    end
  end

  assign near_target = {near_line, exit_offset, 1'b0};
  assign ind_target = i_ind.hit ? i_ind.target : i_btb.long_target;

  assign o_next = ({PC_W{sel_near}} & near_target) |
      ({PC_W{sel_long}} & i_btb.long_target) |
      ({PC_W{sel_ret}} & i_ras_top) |
      ({PC_W{sel_ind}} & ind_target) |
      ({PC_W{sel_fall}} & i_btb.fall_through);

  assign o_exit_slot = o_exit_valid ? exit_slot_taken : SLOT_W'(i_btb.nslots - SLOT_CNT_W'(1));
  assign o_upd.nt_count = o_exit_valid ? exit_cond_below : cond_total;
  assign o_upd.taken = o_exit_valid;

  // Stack action of the exit
  always_comb begin
    o_ras_op = RAS_NONE;
    if (|(exit_hot & is_push)) o_ras_op = RAS_PUSH;
    if (|(exit_hot & is_pop)) o_ras_op = RAS_POP;
    if (|(exit_hot & is_pop_push)) o_ras_op = RAS_POP_PUSH;
  end

  assign o_ret_addr = i_start + PC_W'(ret_offset);

  // Claim compared with every candidate
  logic [LINES-1:0] claim_line_eq;
  logic [SLOTS-1:0] slot_match;
  logic             claim_long_eq;
  logic             claim_ras_eq;
  logic             claim_ind_eq;
  logic             claim_fall_eq;
  logic             claim_fall_upd_eq;

  always_comb begin
    for (int j = 0; j < LINES; j++) begin
      claim_line_eq[j] = i_btb.lines[j] == i_claim_start[PC_W-1:LINE_OFF_W];
    end
  end

  assign claim_long_eq = i_btb.long_target == i_claim_start;
  assign claim_ras_eq = i_ras_top == i_claim_start;
  assign claim_ind_eq = i_ind.hit ? (i_ind.target == i_claim_start) : claim_long_eq;
  assign claim_fall_eq = i_btb.fall_through == i_claim_start;
  assign claim_fall_upd_eq = !i_claim_upd.taken && (i_claim_upd.nt_count == cond_total);

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic target_eq;
      logic near_eq;
      near_eq = |(line_select[i] & claim_line_eq) && !i_claim_start[0] &&
          (i_btb.offsets[i] == i_claim_start[LINE_OFF_W-1:1]);
      target_eq = (is_near[i] && near_eq) || (is_long[i] && claim_long_eq) ||
          (is_ret[i] && claim_ras_eq) || (is_ind[i] && claim_ind_eq);
      slot_match[i] = target_eq && i_claim_upd.taken && (i_claim_upd.nt_count == cond_below[i]);
    end
  end

  assign o_claim_match = |(exit_hot & slot_match) || (sel_fall && claim_fall_eq && claim_fall_upd_eq);

  // Way and second-block target go to the FTQ and select logic, not here
  logic unused_btb;
  assign unused_btb = ^{i_btb.way, i_btb.long_slot, i_btb.second_target};

`ifndef SYNTHESIS
  a_exit_onehot :
  assert property (@(posedge i_clk) i_valid |-> $onehot0(exit_hot))
  else $error("lk_bp_sel_fp: exit not one-hot");

  a_source_onehot :
  assert property (@(posedge i_clk) i_valid |-> $onehot(
      {sel_near, sel_long, sel_ret, sel_ind, sel_fall}
  ))
  else $error("lk_bp_sel_fp: target source not one-hot");

  a_line_onehot :
  assert property (@(posedge i_clk) i_valid |-> $onehot0(
      line_hot
  ) && (sel_near == (line_hot != '0)))
  else $error("lk_bp_sel_fp: near line select broken");

  a_exit_in_block :
  assert property (@(posedge i_clk) i_valid |-> SLOT_CNT_W'(o_exit_slot) < i_btb.nslots)
  else $error("lk_bp_sel_fp: exit slot %0d at or past nslots %0d", o_exit_slot, i_btb.nslots);

  a_clear_slots :
  assert property (@(posedge i_clk) i_valid |-> i_clear_slots <= 2'd2)
  else $error("lk_bp_sel_fp: clear_slots %0d", i_clear_slots);

  for (genvar i = 0; i < SLOTS; i++) begin : g_type_check
    a_type_legal :
    assert property (@(posedge i_clk) i_valid && active[i] |-> i_btb.types[i] <= SLOT_CORET)
    else $error("lk_bp_sel_fp: illegal type %0d in slot %0d", i_btb.types[i], i);
  end
`endif

endmodule
