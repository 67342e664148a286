// Full prediction of each block in P2, L0 check and correction.
// Both blocks of a pair are predicted by the same logic, block 1 seeing the
// stack after block 0's action. Block 0's next start and history update are
// checked against what the L0 claimed; on a difference or an L0 miss we send
// FP's next start straight into the P0 mux and rewrite the L0 entry.
// The unit holds no state.
module lk_bp_sel
  import lk_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  p0_lookup_t         i_p0,
    input  hist_snap_t   [1:0] i_p0_snap,
    input  p0_lookup_t         i_p1,
    input  p0_lookup_t         i_p2,
    input  hist_snap_t   [1:0] i_p2_snap,
    input  l0_result_t         i_p2_claim,
    input  logic               i_pred_enable,
    input  logic               i_dual_enable,
    input  btb_result_t  [1:0] i_btb,
    input  dir_pred_t    [1:0] i_dir,
    input  ind_result_t  [1:0] i_ind,
    input  ras_top_t           i_ras_top,
    input  ftq_idx_t           i_ftq_wr_idx,
    input  sel_write_t         i_sel_upd,
    input  walk_t              i_walk,
    output pred_block_t  [1:0] o_pred,
    output p2_correct_t        o_correct,
    output l0_write_t          o_l0_write,
    output ras_spec_op_t [1:0] o_ras_op,
    output sel_entry_t   [1:0] o_sel,
    output sel_write_t         o_sel_write,
    output logic               o_ev_override,
    output logic               o_ev_misselect
);

  localparam int BLOCKS = 2;

  logic       [BLOCKS-1:0]            block_valid;
  pc_t        [BLOCKS-1:0]            ras_top;
  pc_t        [BLOCKS-1:0]            claim_start;
  hist_upd_t  [BLOCKS-1:0]            claim_upd;
  slot_type_e [BLOCKS-1:0][SLOTS-1:0] types;
  logic       [BLOCKS-1:0]            exit_valid;
  slot_t      [BLOCKS-1:0]            exit_slot;
  pc_t        [BLOCKS-1:0]            next;
  hist_upd_t  [BLOCKS-1:0]            upd;
  ras_op_e    [BLOCKS-1:0]            ras_op;
  pc_t        [BLOCKS-1:0]            ret_addr;
  logic       [BLOCKS-1:0]            claim_match;

  assign block_valid = {BLOCKS{i_p2.valid}} & i_p2.blk_valid;

  // Stack top seen by each block: block 1 sees block 0's action
  always_comb begin
    ras_top[0] = i_ras_top.top[0];
    unique case (ras_op[0])
      RAS_PUSH, RAS_POP_PUSH: ras_top[1] = ret_addr[0];
      RAS_POP: ras_top[1] = i_ras_top.top[1];
      default: ras_top[1] = i_ras_top.top[0];
    endcase
  end

  // Only block 0 is checked against the L0 claim until pairs are selected
  assign claim_start[0] = i_p2_claim.pair.start[0];
  assign claim_upd[0]   = i_p2_claim.pair.upd[0];
  assign claim_start[1] = '0;
  assign claim_upd[1]   = '0;

  for (genvar k = 0; k < BLOCKS; k++) begin : g_block
    lk_bp_sel_fp u_fp (
        .i_clk        (i_clk),
        .i_valid      (block_valid[k]),
        .i_start      (i_p2.start[k]),
        .i_clear_slots(i_p2.clear_slots[k]),
        .i_pred_enable(i_pred_enable),
        .i_btb        (i_btb[k]),
        .i_taken      (i_dir[k].taken),
        .i_ind        (i_ind[k]),
        .i_ras_top    (ras_top[k]),
        .i_claim_start(claim_start[k]),
        .i_claim_upd  (claim_upd[k]),
        .o_types      (types[k]),
        .o_exit_valid (exit_valid[k]),
        .o_exit_slot  (exit_slot[k]),
        .o_next       (next[k]),
        .o_upd        (upd[k]),
        .o_ras_op     (ras_op[k]),
        .o_ret_addr   (ret_addr[k]),
        .o_claim_match(claim_match[k])
    );

    // FTQ write
    assign o_pred[k].valid = block_valid[k];
    assign o_pred[k].start = i_p2.start[k];
    assign o_pred[k].nslots = i_btb[k].nslots;
    assign o_pred[k].exit_valid = exit_valid[k];
    assign o_pred[k].exit_slot = exit_slot[k];
    assign o_pred[k].next = next[k];
    assign o_pred[k].upd = upd[k];
    assign o_pred[k].ras_op = ras_op[k];
    assign o_pred[k].types = types[k];
    assign o_pred[k].dir = i_dir[k];
    assign o_pred[k].btb_hit = i_btb[k].hit;
    assign o_pred[k].btb_way = i_btb[k].way;
    assign o_pred[k].ind_hit = i_ind[k].hit;
    assign o_pred[k].second_target = i_btb[k].second_target;
    assign o_pred[k].snap = i_p2_snap[k];
    assign o_pred[k].alt = '0;

    // Stack action, checkpointed for every predicted block
    assign o_ras_op[k].valid = block_valid[k];
    assign o_ras_op[k].op = ras_op[k];
    assign o_ras_op[k].ret_addr = ret_addr[k];
    assign o_ras_op[k].ftq.entry = i_ftq_wr_idx.entry;
    assign o_ras_op[k].ftq.pos = (k == 1) ? 1'b1 : i_ftq_wr_idx.pos;
  end

  // L0 check of block 0
  logic claim_ok;
  logic correct;

  assign claim_ok = i_p2_claim.hit && (i_p2_claim.pair.blk_valid == 2'b01) && claim_match[0];
  assign correct = block_valid[0] && !claim_ok;

  assign o_correct.valid = correct;
  assign o_correct.misselect = 1'b0;
  assign o_correct.blk_valid = 2'b01;
  assign o_correct.start[0] = next[0];
  assign o_correct.start[1] = '0;
  assign o_correct.pred_start = i_p2.start[0];
  assign o_correct.pred_upd = upd[0];
  assign o_correct.sel_key = sel_key_of(
      i_p2.start[0][22:2], i_p2_snap[0].fold_idx[0][SEL_IDX_W-1:0]
  );
  assign o_correct.sel_upd = '0;

  // Select tables are not read yet
  assign o_sel = '0;
  assign o_sel_write = '0;

  assign o_l0_write.valid = correct;
  assign o_l0_write.key = i_p2.start[0];
  assign o_l0_write.pair.blk_valid = 2'b01;
  assign o_l0_write.pair.start[0] = next[0];
  assign o_l0_write.pair.start[1] = '0;
  assign o_l0_write.pair.upd[0] = upd[0];
  assign o_l0_write.pair.upd[1] = '0;

  // Event pulses leave from a register, one cycle after the override, to keep the P2
  // compare off the output port
  logic override_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      override_r <= 1'b0;
    end else begin
      override_r <= correct && i_p2_claim.hit;
    end
  end

  assign o_ev_override  = override_r;
  assign o_ev_misselect = 1'b0;

  logic unused_top;
  assign unused_top = ^{i_ras_top.top[2], claim_match[1], i_p0, i_p0_snap, i_p1, i_dual_enable,
                       i_sel_upd, i_walk, i_p2.pred_valid, i_p2.pred_start, i_p2.pred_upd,
                       i_p2.sel_key, i_p2.sel_upd, i_p2_snap[1]};

`ifndef SYNTHESIS
  function automatic logic [SLOT_CNT_W-1:0] spec_nslots(logic [PAGE_OFF_W-1:1] offset);
    return (offset[PAGE_OFF_W-1:5] != '1) ? SLOT_CNT_W'(SLOTS) : SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(
        offset[4:1]);
  endfunction

  a_blk_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2.valid |-> i_p2.blk_valid inside {
    2'b01, 2'b11})
  else $error("lk_bp_sel: blk_valid %b in P2", i_p2.blk_valid);

  a_override_is_correct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_override |-> $past(o_correct.valid))
  else $error("lk_bp_sel: override without correction");

  a_correct_checks_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_valid[0] && i_p2_claim.hit &&
      i_p2_claim.pair.blk_valid == 2'b01 |-> o_correct.valid == ((i_p2_claim.pair.start[0] != next[0]) ||
      (i_p2_claim.pair.upd[0] != upd[0])))
  else $error("lk_bp_sel: parallel claim compare disagrees with FP");

  for (genvar k = 0; k < BLOCKS; k++) begin : g_btb_check
    a_nslots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) block_valid[k] |-> i_btb[k].nslots ==
        spec_nslots(
        i_p2.start[k][PAGE_OFF_W-1:1]
    ))
    else $error("lk_bp_sel: block %0d nslots %0d for start %h", k, i_btb[k].nslots, i_p2.start[k]);

    a_fall_through :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) block_valid[k] |-> i_btb[k].fall_through ==
        i_p2.start[k] + PC_W'({i_btb[k].nslots, 1'b0}))
    else $error("lk_bp_sel: block %0d fall-through %h", k, i_btb[k].fall_through);

    a_start_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) block_valid[k] |-> i_btb[k].lines[1] ==
        i_p2.start[k][PC_W-1:LINE_OFF_W])
    else $error("lk_bp_sel: block %0d line L %h", k, i_btb[k].lines[1]);
  end
`endif

endmodule
