// Select tables and the P2 check of a pair.
// In P1 we read the select entries of both blocks of the pair and register them
// with the extra candidate lines into P2. In P2 both blocks are fully predicted,
// B2 is checked against FP(B1) (misselect), the select entry of the block the
// pair came from is written on a misselect or fill, and the next pair (C1, C2)
// is checked against what the L0 put into P1 (override). A restart reads the
// restart select entry of its target on B1's copy, and the restart pair's
// second block is formed from it in the next cycle.
module lk_bp_sel
  import lk_pkg::*;
  import lk_l0_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  p0_lookup_t         i_p0,
    input  hist_snap_t   [1:0] i_p0_snap,
    input  restart_rd_t        i_restart_read,
    output restart_c2_t        o_restart_c2,
    input  p0_lookup_t         i_p1,
    input  p0_lookup_t         i_p2,
    input  hist_snap_t   [1:0] i_p2_snap,
    input  l0_result_t         i_p2_claim,
    input  logic               i_pred_enable,
    input  logic               i_dual_enable,
    input  btb_result_t  [1:0] i_p1_btb,
    input  logic         [1:0] i_p1_btb_valid,
    input  dir_pred_t    [1:0] i_p1_dir,
    input  logic         [1:0] i_p1_dir_valid,
    input  ind_result_t  [1:0] i_ind,
    input  ras_top_t           i_ras_top,
    input  ftq_idx_t           i_ftq_wr_idx,
    input  sel_write_t         i_sel_upd,
    input  walk_t              i_walk,
    output pred_block_t  [1:0] o_pred,
    output p2_correct_t        o_correct,
    output l0_write_t          o_l0_write,
    output logic               o_l0_claim,
    output logic               o_l0_lone,
    output ras_spec_op_t [1:0] o_ras_op,
    output sel_entry_t   [1:0] o_sel,
    output sel_write_t         o_sel_write,
    output logic               o_sel_hold,
    output logic               o_ev_override,
    output logic               o_ev_misselect
);

  // Reset register
  logic rst_n_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  localparam int BLOCKS = 2;
  localparam int CLAIMS = 2;
  localparam int EXT_LINES = 4;

  // P0 reads, P1 data
  logic       [BLOCKS-1:0] rd_valid;
  sel_key_t   [BLOCKS-1:0] rd_key;
  sel_entry_t [BLOCKS-1:0] rd_entry;

  logic       [BLOCKS-1:0] lookup_valid;
  logic                    restart_go;

  for (genvar k = 0; k < BLOCKS; k++) begin : g_read
    assign lookup_valid[k] = i_p0.valid && i_p0.blk_valid[k];
  end

  // The keys come finished from the source mux. No lookup goes in a restart cycle, so the restart
  // read takes B1's copy.
  assign restart_go = i_restart_read.valid;
  assign rd_valid   = {lookup_valid[1], lookup_valid[0] || restart_go};
  assign rd_key     = i_restart_read.key;

  lk_bp_sel_table u_table (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n_r),
      .i_rd_valid(rd_valid),
      .i_rd_key  (rd_key),
      .o_rd_entry(rd_entry),
      .i_write   (o_sel_write),
      .i_upd     (i_sel_upd),
      .i_walk    (i_walk),
      .o_hold    (o_sel_hold)
  );

  // Slots inside the block and past the restart's cleared slots
  function automatic logic [SLOTS-1:0] slot_mask(logic [PAGE_OFF_W-1:1] offset,
                                                 logic [1:0] clear_slots);
    logic [SLOT_CNT_W-1:0] nslots;
    logic [SLOTS-1:0] mask;
    nslots = (offset[PAGE_OFF_W-1:5] != '1) ? SLOT_CNT_W'(SLOTS) :
        SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(offset[4:1]);
    for (int i = 0; i < SLOTS; i++) begin
      mask[i] = (SLOT_CNT_W'(i) < nslots) && (SLOT_W'(i) >= SLOT_W'(clear_slots));
    end
    return mask;
  endfunction

  // Lines beyond the target array's five, L-2 and L+4 to L+6, formed in P1
  sel_entry_t [BLOCKS-1:0]                sel_r;
  logic       [BLOCKS-1:0][SEL_EXITS-1:0] sel_match_r;
  line_t      [BLOCKS-1:0][EXT_LINES-1:0] lines_ext_r;
  logic       [BLOCKS-1:0][    SLOTS-1:0] slot_ok_r;

  // The tag holds the history update of the block's own exit, which is known only in P2. We
  // compare the tag here against the own and shared tag of every exit term and register the hits
  // with the valid bit, so P2 picks one by the exit and the compare stays off the correction.
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      sel_r       <= '0;
      sel_match_r <= '0;
    end else if (i_p1.valid) begin
      for (int k = 0; k < BLOCKS; k++) begin
        sel_r[k] <= i_p1.blk_valid[k] ? rd_entry[k] : '0;
        for (int e = 0; e < SEL_EXITS; e++) begin
          sel_match_r[k][e] <= i_p1.blk_valid[k] && rd_entry[k].valid &&
              sel_tag_match(rd_entry[k].tag, i_p1.start[k][19:5], SEL_TAG_W'(e));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p1.valid) begin
      for (int k = 0; k < BLOCKS; k++) begin
        lines_ext_r[k][0] <= i_p1.start[k][PC_W-1:LINE_OFF_W] - LINE_W'(2);
        lines_ext_r[k][1] <= i_p1.start[k][PC_W-1:LINE_OFF_W] + LINE_W'(4);
        lines_ext_r[k][2] <= i_p1.start[k][PC_W-1:LINE_OFF_W] + LINE_W'(5);
        lines_ext_r[k][3] <= i_p1.start[k][PC_W-1:LINE_OFF_W] + LINE_W'(6);
        slot_ok_r[k]      <= slot_mask(i_p1.start[k][PAGE_OFF_W-1:1], i_p1.clear_slots[k]);
      end
    end
  end

  assign o_sel = sel_r;

  // Restart pair: the second block from the restart select entry, with the
  // fall-through and near codes only. The candidate lines and the fall-through
  // are formed from the restart target while the entry is read, so the entry
  // only picks one of them on its way to P0.
  localparam int RESTART_LINES = 5;

  logic                           restart_read_r;
  pc_t                            restart_pc_r;
  logic       [    SEL_TAG_W-1:0] restart_tag_r;
  logic       [    SEL_TAG_W-1:0] restart_shared_tag;
  sel_entry_t                     restart_entry_r;
  sel_entry_t                     restart_entry;
  logic                           restart_tag_hit;
  line_t      [RESTART_LINES-1:0] restart_lines;
  pc_t                            restart_fall_pc;
  logic       [   SLOT_CNT_W-1:0] restart_nslots;
  logic       [RESTART_LINES-1:0] restart_pick;
  logic                           restart_fall;
  logic                           restart_near;
  line_t                          restart_line;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      restart_read_r <= 1'b0;
    end else begin
      restart_read_r <= restart_go;
    end
    if (restart_go) begin
      restart_pc_r  <= i_restart_read.pc;
      restart_tag_r <= sel_tag_of(i_restart_read.pc[19:5], '0);
    end
    if (restart_read_r) restart_entry_r <= rd_entry[0];
  end

  // Candidates: lines -1 to +3 from the target's line, and its fall-through
  assign restart_nslots = (restart_pc_r[PAGE_OFF_W-1:5] != '1) ? SLOT_CNT_W'(SLOTS) :
      SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(restart_pc_r[4:1]);
  assign restart_fall_pc = restart_pc_r + PC_W'({restart_nslots, 1'b0});

  for (genvar d = 0; d < RESTART_LINES; d++) begin : g_restart_line
    assign restart_lines[d] = restart_pc_r[PC_W-1:LINE_OFF_W] + line_t'(d) - line_t'(1);
  end

  // The code and line bit pick one candidate line
  assign restart_entry = rd_entry[0];
  assign restart_fall = restart_entry.code == SEL_FALL;
  assign restart_shared_tag = sel_exit_of('0);
  assign restart_tag_hit = (restart_entry.tag == restart_tag_r) ||
      (restart_entry.tag == restart_shared_tag);

  always_comb begin
    restart_pick = '0;
    restart_near = 1'b1;
    unique case (restart_entry.code)
      SEL_PREV:  restart_pick[{2'b00, restart_entry.line}] = 1'b1;
      SEL_SAME:  restart_pick[3'd1+{2'b00, restart_entry.line}] = 1'b1;
      SEL_NEXT:  restart_pick[3'd2+{2'b00, restart_entry.line}] = 1'b1;
      SEL_NEXT2: restart_pick[3'd3+{2'b00, restart_entry.line}] = 1'b1;
      default:   restart_near = 1'b0;
    endcase
    restart_line = '0;
    for (int d = 0; d < RESTART_LINES; d++) begin
      restart_line = restart_line | (restart_lines[d] & {LINE_W{restart_pick[d]}});
    end
  end

  assign o_restart_c2.valid = restart_read_r && restart_entry.valid && restart_tag_hit &&
      (restart_near || restart_fall) && i_dual_enable;
  assign o_restart_c2.start = restart_fall ? restart_fall_pc :
      {restart_line, restart_entry.offset, 1'b0};
  assign o_restart_c2.upd = restart_entry.upd;

  // Target array result, registered here at the end of P1 so that no path runs from the target
  // array's port to the correction. Only the hit bits are reset, so P2 sees no stale hit out of
  // reset.
  btb_result_t [BLOCKS-1:0] btb_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < BLOCKS; k++) begin
      if (!rst_n_r) begin
        btb_r[k].hit <= 1'b0;
      end else if (i_p1_btb_valid[k]) begin
        btb_r[k] <= i_p1_btb[k];
      end
    end
  end

  // Direction records, registered here at the end of P1 for the same reason
  dir_pred_t [BLOCKS-1:0] dir_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < BLOCKS; k++) begin
      if (i_p1_dir_valid[k]) dir_r[k] <= i_p1_dir[k];
    end
  end

  // P2: full predictions. Block 1 sees the stack after block 0's action.
  logic       [BLOCKS-1:0]                             block_valid;
  pc_t        [BLOCKS-1:0]                             ras_top;
  pc_t        [BLOCKS-1:0]                             ras_below;
  pc_t        [BLOCKS-1:0][CLAIMS-1:0]                 claim_start;
  hist_upd_t  [BLOCKS-1:0][CLAIMS-1:0]                 claim_upd;
  slot_type_e [BLOCKS-1:0][ SLOTS-1:0]                 types;
  logic       [BLOCKS-1:0]                             exit_valid;
  slot_t      [BLOCKS-1:0]                             exit_slot;
  pc_t        [BLOCKS-1:0]                             next;
  hist_upd_t  [BLOCKS-1:0]                             upd;
  ras_op_e    [BLOCKS-1:0]                             ras_op;
  pc_t        [BLOCKS-1:0]                             ret_addr;
  logic       [BLOCKS-1:0][ SLOTS-1:0]                 exit_hot;
  logic       [BLOCKS-1:0][ SLOTS-1:0][LINE_OFF_W-1:0] slot_ret_low;
  logic       [BLOCKS-1:0][ SLOTS-1:0]                 slot_ret_up;
  pc_t        [BLOCKS-1:0]                             ras_c2;
  logic       [BLOCKS-1:0]                             ras_top_match;
  logic       [BLOCKS-1:0]                             ras_below_match;
  logic       [BLOCKS-1:0]                             ras_c2_match;
  logic       [BLOCKS-1:0]                             ret_match;
  logic       [BLOCKS-1:0]                             c2_match;
  pc_t        [BLOCKS-1:0]                             ras_after;
  logic       [BLOCKS-1:0][CLAIMS-1:0]                 claim_match;
  sel_entry_t [BLOCKS-1:0]                             code;
  logic       [BLOCKS-1:0]                             c2_valid;
  pc_t        [BLOCKS-1:0]                             c2;
  alt_t       [BLOCKS-1:0]                             alt;

  assign block_valid = {BLOCKS{i_p2.valid}} & i_p2.blk_valid;

  // Stack view of each block and the block selected after a return
  logic [LINE_W-4:0] claim_hi_inc;
  logic [LINE_W-4:0] claim_hi_dec;

  assign claim_hi_inc = i_p2_claim.pair.start[1][PC_W-1:LINE_OFF_W+3] + (LINE_W - 3)'(1);
  assign claim_hi_dec = i_p2_claim.pair.start[1][PC_W-1:LINE_OFF_W+3] - (LINE_W - 3)'(1);

  lk_bp_sel_ras u_ras (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n_r),
      .i_valid             (block_valid[1]),
      .i_ras_top           (i_ras_top),
      .i_sel               (sel_r),
      .i_claim_second      (i_p2_claim.pair.start[1]),
      .i_claim_hi_inc      (claim_hi_inc),
      .i_claim_hi_dec      (claim_hi_dec),
      .i_first_lines       (btb_r[0].lines),
      .i_first_line_above  (lines_ext_r[0][1]),
      .i_first_ras_op      (ras_op[0]),
      .i_first_ret_addr    (ret_addr[0]),
      .i_first_ret_match   (ret_match[0]),
      .i_first_exit_hot    (exit_hot[0]),
      .i_first_slot_ret_low(slot_ret_low[0]),
      .i_first_slot_ret_up (slot_ret_up[0]),
      .o_ras_top           (ras_top),
      .o_ras_below         (ras_below),
      .o_ras_c2            (ras_c2),
      .o_ras_top_match     (ras_top_match),
      .o_ras_below_match   (ras_below_match),
      .o_ras_c2_match      (ras_c2_match)
  );

  // Block 0 checks B2 and, when it is the last block, the L0 claim; block 1
  // checks the L0 claim
  assign claim_start[0][0] = i_p2.start[1];
  assign claim_upd[0][0]   = i_p2.sel_upd;
  assign claim_start[0][1] = i_p2_claim.pair.start[0];
  assign claim_upd[0][1]   = i_p2_claim.pair.upd[0];
  assign claim_start[1][0] = i_p2_claim.pair.start[0];
  assign claim_upd[1][0]   = i_p2_claim.pair.upd[0];
  assign claim_start[1][1] = i_p2_claim.pair.start[0];
  assign claim_upd[1][1]   = i_p2_claim.pair.upd[0];

  for (genvar k = 0; k < BLOCKS; k++) begin : g_block
    lk_bp_sel_fp #(
        .CLAIMS(CLAIMS)
    ) u_fp (
        .i_clk            (i_clk),
        .i_rst_n          (rst_n_r),
        .i_valid          (block_valid[k]),
        .i_start          (i_p2.start[k]),
        .i_clear_slots    (i_p2.clear_slots[k]),
        .i_slot_ok        (slot_ok_r[k]),
        .i_pred_enable    (i_pred_enable),
        .i_btb            (btb_r[k]),
        .i_lines_ext      (lines_ext_r[k]),
        .i_taken          (dir_r[k].taken),
        .i_ind            (i_ind[k]),
        .i_ras_top        (ras_top[k]),
        .i_ras_below      (ras_below[k]),
        .i_ras_c2         (ras_c2[k]),
        .i_claim_second   (i_p2_claim.pair.start[1]),
        .i_claim_hi_inc   (claim_hi_inc),
        .i_claim_hi_dec   (claim_hi_dec),
        .i_ras_top_match  (ras_top_match[k]),
        .i_ras_below_match(ras_below_match[k]),
        .i_ras_c2_match   (ras_c2_match[k]),
        .i_sel            (sel_r[k]),
        .i_sel_match      (sel_match_r[k]),
        .i_dual_enable    (i_dual_enable),
        .i_claim_start    (claim_start[k]),
        .i_claim_upd      (claim_upd[k]),
        .o_types          (types[k]),
        .o_exit_valid     (exit_valid[k]),
        .o_exit_slot      (exit_slot[k]),
        .o_next           (next[k]),
        .o_upd            (upd[k]),
        .o_ras_op         (ras_op[k]),
        .o_ret_addr       (ret_addr[k]),
        .o_exit_hot       (exit_hot[k]),
        .o_slot_ret_low   (slot_ret_low[k]),
        .o_slot_ret_up    (slot_ret_up[k]),
        .o_ras_after      (ras_after[k]),
        .o_claim_match    (claim_match[k]),
        .o_code           (code[k]),
        .o_c2_valid       (c2_valid[k]),
        .o_c2             (c2[k]),
        .o_c2_match       (c2_match[k]),
        .o_ret_match      (ret_match[k]),
        .o_alt            (alt[k])
    );
  end

  // The block X the pair in P2 came from is the last block P2 wrote before it.
  // Its L0 key, whether it exits through an indirect transfer and whether it
  // hit the target array are kept from that write.
  pc_t  from_key_r;
  logic from_indirect_r;
  logic from_hit_r;
  logic from_second;

  // Misselect, fill and the last block Z. After an indirect exit no pair has a
  // second block, so there is nothing to fill.
  logic misselect;
  logic fill;
  logic pair_ok;
  logic last;

  assign misselect = block_valid[1] && !claim_match[0][0];
  assign pair_ok = block_valid[1] && claim_match[0][0];
  assign fill = block_valid[0] && !i_p2.blk_valid[1] && i_dual_enable &&
      (!i_p2.pred_valid || !from_indirect_r);
  assign last = pair_ok;

  // Next pair after each block as the last one, and its check against the L0
  // claim. The misselect check picks one at the very end.
  p2_correct_t [BLOCKS-1:0] next_pair;
  logic        [BLOCKS-1:0] claim_ok_by_last;
  logic        [BLOCKS-1:0] claim_first_by_last;

  assign claim_first_by_last = {claim_match[1][0], claim_match[0][1]};

  for (genvar k = 0; k < BLOCKS; k++) begin : g_next_pair
    assign next_pair[k].valid = 1'b1;
    assign next_pair[k].misselect = 1'b0;
    assign next_pair[k].blk_valid = {c2_valid[k], 1'b1};
    assign next_pair[k].start[0] = next[k];
    assign next_pair[k].start[1] = c2[k];
    assign next_pair[k].pred_start = i_p2.start[k];
    assign next_pair[k].pred_upd = upd[k];
    assign next_pair[k].sel_key = sel_key_of(
        i_p2.start[k][22:2],
        i_p2_snap[k].fold_idx[SEL_HIST_FOLD][SEL_IDX_W-1:0],
        i_p2_snap[k].phist[SEL_IDX_W-1:0],
        dir_r[k].link
    );
    assign next_pair[k].sel_upd = c2_valid[k] ? sel_r[k].upd : '0;

    // A claim without a second block goes on alone even where the select entry gives one
    assign claim_ok_by_last[k] = i_p2_claim.hit && i_p2_claim.pair.blk_valid[0] &&
        claim_first_by_last[k] && (!i_p2_claim.pair.blk_valid[1] || (c2_valid[k] &&
        c2_match[k] && (i_p2_claim.pair.upd[1] == sel_r[k].upd)));
  end

  // Override after B1 alone or after the pair
  logic override_first;
  logic override_second;
  logic override;
  logic correct;

  assign override_first = block_valid[0] && !block_valid[1] && !claim_ok_by_last[0];
  assign override_second = pair_ok && !claim_ok_by_last[1];
  assign override = override_first || override_second;
  assign correct = misselect || override;

  // Correction pair, predicted from Z (B1 on a misselect). Its fields are
  // picked by the misselect check alone and mean nothing without the valid
  // bit, which keeps the override compare off the wide mux.
  always_comb begin
    o_correct = pair_ok ? next_pair[1] : next_pair[0];
    o_correct.valid = correct;
    o_correct.misselect = misselect;
  end

  // Select write of a misselect or fill: the code of FP(B1) into the entry
  // that chose B2, with a count formed from X's entry as X's lookup read it
  sel_entry_t                 from_entry_r;
  sel_entry_t                 chose_entry;
  logic                       sel_same;
  logic       [         19:5] writer_start;
  hist_upd_t                  writer_upd;
  logic       [SEL_TAG_W-1:0] writer_tag;
  logic       [SEL_TAG_W-1:0] writer_shared_tag;
  logic                       tag_own;
  logic                       tag_foreign;
  logic                       decay;
  sel_entry_t                 sel_new;

  // A restart pair was chosen by the restart select entry, which is tagged with the zero update
  assign chose_entry = i_p2.pred_valid ? from_entry_r : restart_entry_r;
  assign writer_start = i_p2.pred_valid ? i_p2.pred_start[19:5] : i_p2.start[0][19:5];
  assign writer_upd = i_p2.pred_valid ? i_p2.pred_upd : '0;
  assign writer_tag = sel_tag_of(writer_start, writer_upd);
  assign writer_shared_tag = sel_exit_of(writer_upd);
  assign tag_own = chose_entry.tag == writer_tag;
  assign tag_foreign = !sel_tag_match(chose_entry.tag, writer_start, writer_shared_tag);
  assign sel_same = (chose_entry.code == code[0].code) && (chose_entry.line == code[0].line) &&
      (chose_entry.offset == code[0].offset) && (chose_entry.upd == code[0].upd);

  // B1's conditionals up to its exit. One whose provider counter is weak may turn on the next
  // pass, so its code is written with the valid bit clear.
  logic [SLOTS-1:0] b1_weak;
  logic             b1_firm;

  for (genvar i = 0; i < SLOTS; i++) begin : g_b1_weak
    logic counter_weak;
    logic up_to_exit;

    assign counter_weak = (dir_r[0].provider[i] != '0) ?
        (dir_r[0].prov_ctr[i] inside {3'd3, 3'd4}) : (dir_r[0].prov_ctr[i][1:0] inside {2'd1, 2'd2});
    assign up_to_exit = !exit_valid[0] || ((exit_hot[0] >> i) != '0);
    assign b1_weak[i] = is_cond(types[0][i]) && counter_weak && up_to_exit;
  end

  assign b1_firm = !(|b1_weak);

  // A fill that finds the stored code again with B1 firm raises the count, and every other write
  // clears it. When the entry does not carry the writer's own tag, such a fill writes the shared
  // tag of the writer's exit, so blocks of one key and one code still reach the level together
  // while the block's other exits stay apart. Any other write over an entry that does not match
  // the writer, with a count above zero, decays it instead: count one lower, no second block, code
  // and tag kept, so a block that shares the row with a busy loop block cannot misselect on the
  // loop block's code.
  logic                  conf_raise;
  logic [SEL_CONF_W-1:0] conf_level;

  assign conf_raise = fill && code[0].valid && sel_same && b1_firm;
  assign decay = tag_foreign && !conf_raise && (chose_entry.conf != '0);
  assign conf_level = i_p2.pred_valid ? SEL_CONF_W'(SEL_LEVEL) : SEL_CONF_W'(SEL_RESTART_LEVEL);

  always_comb begin
    if (decay) begin
      sel_new       = chose_entry;
      sel_new.conf  = chose_entry.conf - SEL_CONF_W'(1);
      sel_new.valid = 1'b0;
    end else begin
      sel_new     = code[0];
      sel_new.tag = (conf_raise && !tag_own) ? writer_shared_tag : writer_tag;
      if (!code[0].valid) sel_new.tag = '0;
      sel_new.conf = '0;
      if (conf_raise) sel_new.conf = chose_entry.conf + SEL_CONF_W'(chose_entry.conf != '1);
      sel_new.valid = code[0].valid && (sel_new.conf >= conf_level);
    end
  end

  assign o_sel_write.valid = misselect || fill;
  assign o_sel_write.key   = i_p2.sel_key;
  assign o_sel_write.entry = sel_new;

  // L0 write: the override's pair keyed by Z, else the pair (B1, FP(B1)) keyed
  // by the block the pair came from. A block's key holds the select key of the
  // pair it was written in, so the key of the block a pair came from is the one
  // of the last block written before it.
  l0_write_t [BLOCKS-1:0] override_write;
  l0_write_t              pair_write;

  for (genvar k = 0; k < BLOCKS; k++) begin : g_override_write
    assign override_write[k].valid = 1'b1;
    assign override_write[k].key = l0_key_of(i_p2.start[k], i_p2.pred_start[L0_PATH_W:1]);
    assign override_write[k].pair.blk_valid = next_pair[k].blk_valid;
    assign override_write[k].pair.start = next_pair[k].start;
    assign override_write[k].pair.upd[0] = upd[k];
    assign override_write[k].pair.upd[1] = next_pair[k].sel_upd;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      from_key_r      <= '0;
      from_indirect_r <= 1'b0;
      from_hit_r      <= 1'b0;
      from_entry_r    <= '0;
    end else if (block_valid[0]) begin
      from_key_r      <= override_write[pair_ok].key;
      from_indirect_r <= !code[pair_ok].valid;
      from_hit_r      <= btb_r[pair_ok].hit;
      from_entry_r    <= sel_r[pair_ok];
    end
  end

  // The pair stored for X has a second block when the entry just written gives
  // one after X
  assign from_second = sel_new.valid && ((sel_new.code != SEL_LONG) || from_hit_r);

  assign pair_write.valid = 1'b1;
  assign pair_write.key = from_key_r;
  assign pair_write.pair.blk_valid = {from_second, 1'b1};
  assign pair_write.pair.start[0] = i_p2.start[0];
  assign pair_write.pair.start[1] = next[0];
  assign pair_write.pair.upd[0] = i_p2.pred_upd;
  assign pair_write.pair.upd[1] = upd[0];

  // Only a fill needs the override compare to pick the contents; otherwise the
  // misselect check picks them, and the valid bit alone waits for the compare.
  // A fill that confirms X's code keeps the L0 write, so that X's L0 pair has
  // the second block its select entry now gives. A restart pair has no X to
  // key a pair write.
  always_comb begin
    if (fill && i_p2.pred_valid) begin
      o_l0_write = (override_first && !from_second) ? override_write[0] : pair_write;
    end else if (misselect && i_p2.pred_valid) begin
      o_l0_write = pair_write;
    end else begin
      o_l0_write = pair_ok ? override_write[1] : override_write[0];
    end
    o_l0_write.valid = override || (i_p2.pred_valid && (misselect || fill));
  end

  // Claim of the pair in P2, taken up by every pair written. A claim of one block where the
  // select entry gives two is never confirmed, even when it goes on.
  assign o_l0_claim = block_valid[0] && i_p2_claim.hit;
  assign o_l0_lone  = !i_p2_claim.pair.blk_valid[1] && c2_valid[last];

  // FTQ write and stack actions
  logic [BLOCKS-1:0] write_valid;

  assign write_valid = {pair_ok, block_valid[0]};

  for (genvar k = 0; k < BLOCKS; k++) begin : g_out
    assign o_pred[k].valid = write_valid[k];
    assign o_pred[k].start = i_p2.start[k];
    assign o_pred[k].nslots = btb_r[k].nslots;
    assign o_pred[k].exit_valid = exit_valid[k];
    assign o_pred[k].exit_slot = exit_slot[k];
    assign o_pred[k].next = next[k];
    assign o_pred[k].upd = upd[k];
    assign o_pred[k].ras_op = ras_op[k];
    assign o_pred[k].types = types[k];
    assign o_pred[k].dir = dir_r[k];
    assign o_pred[k].btb_hit = btb_r[k].hit;
    assign o_pred[k].btb_way = btb_r[k].way;
    assign o_pred[k].ind_hit = i_ind[k].hit;
    assign o_pred[k].second_target = btb_r[k].second_target;
    assign o_pred[k].snap = i_p2_snap[k];
    assign o_pred[k].alt = alt[k];

    assign o_ras_op[k].valid = write_valid[k];
    assign o_ras_op[k].op = ras_op[k];
    assign o_ras_op[k].ret_addr = ret_addr[k];
    assign o_ras_op[k].ftq.entry = i_ftq_wr_idx.entry;
    assign o_ras_op[k].ftq.pos = (k == 1) ? 1'b1 : i_ftq_wr_idx.pos;
  end

  // Event pulses leave from registers, one cycle after the correction, to keep
  // the P2 compare off the output port
  logic override_r;
  logic misselect_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      override_r  <= 1'b0;
      misselect_r <= 1'b0;
    end else begin
      override_r  <= override;
      misselect_r <= misselect;
    end
  end

  assign o_ev_override  = override_r;
  assign o_ev_misselect = misselect_r;

  logic unused_sel;
  assign unused_sel = ^{
    chose_entry.valid,
    restart_entry.conf,
    ras_after,
    code[1],
    exit_hot[1],
    slot_ret_low[1],
    slot_ret_up[1],
    ret_match[1],
    i_p0,
    i_p0_snap,
    i_p1
  };

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  function automatic logic [SLOT_CNT_W-1:0] spec_nslots(logic [PAGE_OFF_W-1:1] offset);
    return (offset[PAGE_OFF_W-1:5] != '1) ? SLOT_CNT_W'(SLOTS) : SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(
        offset[4:1]);
  endfunction

  a_blk_valid :
  assert property (@(posedge i_clk) disable iff (checks_off) i_p2.valid |-> i_p2.blk_valid inside {
    2'b01, 2'b11})
  else $error("lk_bp_sel: blk_valid %b in P2", i_p2.blk_valid);

  a_second_predicted :
  assert property (@(posedge i_clk) disable iff (checks_off) block_valid[1] |-> i_p2.pred_valid ||
      (i_p2.sel_key == restart_key_of(
      i_p2.start[0][22:2]
  )))
  else $error("lk_bp_sel: second block without the block it was predicted from");

  a_restart_read_alone :
  assert property (@(posedge i_clk) disable iff (checks_off) restart_go |-> !i_p0.valid)
  else $error("lk_bp_sel: lookup in a restart cycle");

  a_correct_one_kind :
  assert property (@(posedge i_clk) disable iff (checks_off) !(misselect && override))
  else $error("lk_bp_sel: misselect and override at once");

  a_correct_needs_p2 :
  assert property (@(posedge i_clk) disable iff (checks_off) o_correct.valid |-> block_valid[0])
  else $error("lk_bp_sel: correction without a pair in P2");

  a_misselect_flag :
  assert property (@(posedge i_clk) disable iff (checks_off) o_correct.valid |->
      (o_correct.misselect == misselect))
  else $error("lk_bp_sel: misselect flag disagrees");

  a_second_block_write :
  assert property (@(posedge i_clk) disable iff (checks_off) o_pred[1].valid |->
      (block_valid[1] && !misselect && o_pred[0].valid && (i_p2.start[1] == next[0]) &&
      (i_p2.sel_upd == upd[0])))
  else $error("lk_bp_sel: second block written without matching FP(B1)");

  a_misselect_differs :
  assert property (@(posedge i_clk) disable iff (checks_off) misselect |->
      (i_p2.start[1] != next[0]) || (i_p2.sel_upd != upd[0]))
  else $error("lk_bp_sel: misselect although B2 matches FP(B1)");

  a_sel_write_in_p2 :
  assert property (@(posedge i_clk) disable iff (checks_off) o_sel_write.valid |-> i_p2.valid)
  else $error("lk_bp_sel: select write without a pair in P2");

  a_sel_write_entry :
  assert property (@(posedge i_clk) disable iff (checks_off) o_sel_write.valid && !decay |->
      (code[0].valid ? (o_sel_write.entry.upd == upd[0]) :
      ((o_sel_write.entry == '0) && exit_valid[0] &&
      (types[0][exit_slot[0]] inside {SLOT_ICALL, SLOT_IJUMP}))))
  else $error("lk_bp_sel: select write %p after exit slot %0d", o_sel_write.entry, exit_slot[0]);

  a_sel_write_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_sel_write.valid |->
      o_sel_write.entry.valid ==
      (!decay && code[0].valid && (o_sel_write.entry.conf >= conf_level)))
  else
    $error(
        "lk_bp_sel: select write valid %b with count %0d",
        o_sel_write.entry.valid,
        o_sel_write.entry.conf
    );

  // A block's own tag is never the shared tag
  a_writer_tag :
  assert property (@(posedge i_clk) disable iff (checks_off) o_sel_write.valid |-> writer_tag != '0)
  else $error("lk_bp_sel: select write from %h with tag 0", writer_tag);

  // A written entry carries the writer's own tag, the shared tag of its exit after a confirming
  // fill over an entry without its own tag, or is the no-second-block zero, unless it decays
  a_sel_write_tag :
  assert property (@(posedge i_clk) disable iff (checks_off) o_sel_write.valid && !decay |->
      (!code[0].valid ? (o_sel_write.entry.tag == '0) :
      (conf_raise && (chose_entry.tag != writer_tag)) ?
      (o_sel_write.entry.tag == writer_shared_tag) : (o_sel_write.entry.tag == writer_tag)))
  else
    $error(
        "lk_bp_sel: select write tag %h over tag %h, writer's tag %h",
        o_sel_write.entry.tag,
        chose_entry.tag,
        writer_tag
    );

  // An entry without the writer's own tag is only ever written counting up from the entry read
  a_sel_shared_count :
  assert property (@(posedge i_clk) disable iff (checks_off) o_sel_write.valid && !decay &&
      code[0].valid && (o_sel_write.entry.tag != writer_tag) |->
      (o_sel_write.entry.conf != '0) &&
      (o_sel_write.entry.conf == chose_entry.conf + SEL_CONF_W'(chose_entry.conf != '1)))
  else
    $error(
        "lk_bp_sel: shared select write with count %0d over count %0d",
        o_sel_write.entry.conf,
        chose_entry.conf
    );

  // A fill that confirms the code over an entry that does not match the writer shares it for the
  // writer's exit and never decays it
  a_sel_share_not_decay :
  assert property (@(posedge i_clk) disable iff (checks_off) o_sel_write.valid && tag_foreign &&
      conf_raise |-> !decay && (o_sel_write.entry.tag == writer_shared_tag))
  else $error("lk_bp_sel: confirming fill over tag %h not shared", chose_entry.tag);

  a_sel_decay :
  assert property (@(posedge i_clk) disable iff (checks_off) o_sel_write.valid && decay |->
      (o_sel_write.entry.tag != writer_tag) &&
      (o_sel_write.entry.tag != writer_shared_tag) && !o_sel_write.entry.valid &&
      (o_sel_write.entry.conf == chose_entry.conf - SEL_CONF_W'(1)) &&
      (o_sel_write.entry.tag == chose_entry.tag) && (o_sel_write.entry.code == chose_entry.code) &&
      (o_sel_write.entry.line == chose_entry.line) &&
      (o_sel_write.entry.offset == chose_entry.offset) &&
      (o_sel_write.entry.upd == chose_entry.upd))
  else $error("lk_bp_sel: decayed select write %p from %p", o_sel_write.entry, chose_entry);

  // Only a valid entry of the pair's own tag or the shared tag of its exit gives a second block,
  // so a misselect never decays and always writes the writer's own tag
  a_misselect_tag :
  assert property (@(posedge i_clk) disable iff (checks_off) misselect |-> !tag_foreign &&
      chose_entry.valid && (chose_entry.conf >= conf_level) &&
      (!code[0].valid || (o_sel_write.entry.tag == writer_tag)))
  else
    $error(
        "lk_bp_sel: misselect on an entry of tag %h count %0d, writer's tag %h",
        chose_entry.tag,
        chose_entry.conf,
        writer_tag
    );

  a_restart_second_tag :
  assert property (@(posedge i_clk) disable iff (checks_off) o_restart_c2.valid |-> sel_tag_match(
      restart_entry.tag, restart_pc_r[19:5], sel_exit_of('0)
  ))
  else $error("lk_bp_sel: restart pair from an entry of tag %h", restart_entry.tag);

  // The entry that gives a second block is valid and carries the own or shared tag of the block's
  // exit as P2 found it
  for (genvar k = 0; k < BLOCKS; k++) begin : g_tag_check
    a_second_tag :
    assert property (@(posedge i_clk) disable iff (checks_off) block_valid[k] && c2_valid[k] |->
        sel_r[k].valid && sel_tag_match(
        sel_r[k].tag, i_p2.start[k][19:5], sel_exit_of(upd[k])
    ))
    else
      $error(
          "lk_bp_sel: block %0d selects after %h (update %p) from an entry of tag %h",
          k,
          i_p2.start[k],
          upd[k],
          sel_r[k].tag
      );
  end

  a_sel_upd_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_sel_upd.valid |->
      (i_sel_upd.entry.conf == '0) && !i_sel_upd.entry.valid)
  else $error("lk_bp_sel: update-queue select write with count %0d", i_sel_upd.entry.conf);

  a_l0_write_in_p2 :
  assert property (@(posedge i_clk) disable iff (checks_off) o_l0_write.valid |-> block_valid[0] &&
      (override || (i_p2.pred_valid && (misselect || fill))))
  else $error("lk_bp_sel: L0 write without a correction or fill");

  a_override_event :
  assert property (@(posedge i_clk) disable iff (checks_off) o_ev_override |-> $past(
      o_correct.valid && !o_correct.misselect
  ))
  else $error("lk_bp_sel: override event without an override");

  a_misselect_event :
  assert property (@(posedge i_clk) disable iff (checks_off) o_ev_misselect |-> $past(
      o_correct.valid && o_correct.misselect
  ))
  else $error("lk_bp_sel: misselect event without a misselect");

  a_claim_first :
  assert property (@(posedge i_clk) disable iff (checks_off) block_valid[0] && !misselect |->
      claim_first_by_last[last] == ((i_p2_claim.pair.start[0] == next[last]) &&
      (i_p2_claim.pair.upd[0] == upd[last])))
  else $error("lk_bp_sel: parallel claim compare disagrees with FP");

  a_override_rule :
  assert property (@(posedge i_clk) disable iff (checks_off) block_valid[0] && !misselect |->
      override == !(i_p2_claim.hit && i_p2_claim.pair.blk_valid[0] &&
      (i_p2_claim.pair.start[0] == next_pair[last].start[0]) &&
      (i_p2_claim.pair.upd[0] == next_pair[last].pred_upd) && (!i_p2_claim.pair.blk_valid[1] ||
      (next_pair[last].blk_valid[1] && (i_p2_claim.pair.start[1] == next_pair[last].start[1]) &&
      (i_p2_claim.pair.upd[1] == next_pair[last].sel_upd)))))
  else $error("lk_bp_sel: override disagrees with the claim compare");

  pc_t from_start_r;

  always_ff @(posedge i_clk) begin
    if (block_valid[0]) from_start_r <= i_p2.start[pair_ok];
  end

  a_l0_from_key :
  assert property (@(posedge i_clk) disable iff (checks_off) block_valid[0] && i_p2.pred_valid |->
      i_p2.pred_start == from_start_r)
  else $error("lk_bp_sel: pair from %h after block %h", i_p2.pred_start, from_start_r);

  a_l0_write_one_source :
  assert property (@(posedge i_clk) disable iff (checks_off) $onehot0(
      {override_first, override_second, misselect}
  ))
  else $error("lk_bp_sel: two L0 write sources");

  a_no_second_when_off :
  assert property (@(posedge i_clk) disable iff (checks_off) o_correct.valid && !i_dual_enable |->
      o_correct.blk_valid == 2'b01)
  else $error("lk_bp_sel: second block while dual-block prediction is off");

  for (genvar k = 0; k < BLOCKS; k++) begin : g_btb_check
    a_nslots :
    assert property (@(posedge i_clk) disable iff (checks_off) block_valid[k] |-> btb_r[k].nslots ==
        spec_nslots(
        i_p2.start[k][PAGE_OFF_W-1:1]
    ))
    else $error("lk_bp_sel: block %0d nslots %0d for start %h", k, btb_r[k].nslots, i_p2.start[k]);

    a_fall_through :
    assert property (@(posedge i_clk) disable iff (checks_off) block_valid[k] |->
        btb_r[k].fall_through == i_p2.start[k] + PC_W'({btb_r[k].nslots, 1'b0}))
    else $error("lk_bp_sel: block %0d fall-through %h", k, btb_r[k].fall_through);

    a_lines :
    assert property (@(posedge i_clk) disable iff (checks_off) block_valid[k] |->
        (btb_r[k].lines[1] == i_p2.start[k][PC_W-1:LINE_OFF_W]) &&
        (lines_ext_r[k][0] == i_p2.start[k][PC_W-1:LINE_OFF_W] - LINE_W'(2)) &&
        (lines_ext_r[k][1] == btb_r[k].lines[4] + LINE_W'(1)))
    else $error("lk_bp_sel: block %0d candidate lines around %h", k, i_p2.start[k]);
  end
`endif

endmodule
