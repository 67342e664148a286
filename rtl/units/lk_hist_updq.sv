// Retire update queue. Retired blocks arrive in order, up to two a cycle, and each
// table write they need waits in that table's queue: direction, target array and
// indirect. An update reads the tables through the second block's RAM copy in a
// cycle without a second lookup, taking the oldest write of every table whose
// write buffer has room, so writes of different blocks to different tables share
// an update. Lookups are held only while a queue is nearly full. Select writes
// leave one a cycle unless the select tables hold.
module lk_hist_updq
  import lk_pkg::*;
  import lk_hist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Retired blocks from the FTQ
    input  retire_block_t [1:0] i_retire,
    input  logic          [1:0] i_first,
    output logic                o_retire_ready,
    output logic                o_retired,
    output ftq_idx_t            o_retired_idx,
    output ras_commit_t   [1:0] o_ras_commit,

    // Arbitration against lookups
    input  logic i_block,
    input  logic i_pair_lookup,
    input  logic i_dir_room,
    input  logic i_btb_room,
    input  logic i_ind_room,
    input  logic i_sel_hold,
    output logic o_hold,

    // Table updates
    output dir_update_t o_dir_upd,
    output btb_update_t o_btb_upd,
    output ind_update_t o_ind_upd,
    output sel_write_t  o_sel_upd
);

  localparam int CNT_W = $clog2(UPDQ_DEPTH) + 1;
  localparam int HOLD_ABOVE = 12;
  localparam int SEL_DEPTH = 4;
  localparam int SEL_CNT_W = $clog2(SEL_DEPTH) + 1;
  localparam int SEL_DATA_W = $bits(sel_write_t);

  ras_commit_t [           1:0]            commit_r;

  logic                                    accept;
  dir_update_t [           1:0]            dir_in;
  btb_update_t [           1:0]            btb_in;
  ind_update_t [           1:0]            ind_in;
  btb_update_t [           1:0]            second_in;
  sel_write_t  [           1:0]            sel_in;
  logic        [           1:0]            dir_push;
  logic        [           3:0]            btb_push;
  logic        [           1:0]            ind_push;
  logic        [           1:0]            sel_push;
  dir_update_t                             dir_head;
  btb_update_t                             btb_head;
  ind_update_t                             ind_head;
  logic        [SEL_DATA_W-1:0]            sel_head;
  logic        [     CNT_W-1:0]            dir_count;
  logic        [     CNT_W-1:0]            btb_count;
  logic        [     CNT_W-1:0]            ind_count;
  logic        [ SEL_CNT_W-1:0]            sel_count;
  logic        [          16:1]            last_start_r;
  logic                                    issue;
  logic                                    dir_go;
  logic                                    btb_go;
  logic                                    ind_go;
  logic                                    crowded;
  logic                                    sel_go;
  ras_commit_t [           1:0]            commit;
  ras_commit_t [           1:0]            each;
  ras_op_e     [           1:0]            commit_op;
  slot_type_e  [           1:0][SLOTS-1:0] actual;
  logic        [           1:0][SLOTS-1:0] executed;
  logic        [           1:0][SLOTS-1:0] dir_changes;
  slot_type_e  [           1:0]            exit_type;
  logic        [           1:0]            exit_is_pred;
  logic        [           1:0]            exit_taken;
  hist_upd_t   [           1:0]            exit_upd;
  logic        [           1:0]            exit_indirect;
  logic        [           1:0]            ind_wrong;
  logic        [           1:0]            type_changed;
  logic        [           1:0]            known_transfer;
  logic                                    unused_retire;

  // A slot changes the direction tables when its direction was wrong, when its provider counter
  // is not saturated toward the outcome, or when the provider's u would move
  function automatic logic dir_slot_changes(logic taken, logic alt_taken, logic [2:0] provider,
                                            logic [2:0] counter,
                                            logic [TAGE_TABLES-1:0][1:0] table_u, logic outcome);
    logic [1:0] u;
    u = '0;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      if (provider == 3'(t + 1)) u = table_u[t];
    end
    if (taken != outcome) return 1'b1;
    if (provider == '0) return counter != (outcome ? 3'd3 : 3'd0);
    if (counter != (outcome ? 3'd7 : 3'd0)) return 1'b1;
    return (counter[2] != alt_taken) && ((counter[2] == outcome) ? (u != 2'd3) : (u != 2'd0));
  endfunction

  // Room for the most that two blocks can add to every queue
  assign o_retire_ready = (int'(dir_count) <= UPDQ_DEPTH - 2) &&
      (int'(btb_count) <= UPDQ_DEPTH - 4) && (int'(ind_count) <= UPDQ_DEPTH - 2) &&
      (int'(sel_count) <= SEL_DEPTH - 2);
  assign accept = o_retire_ready && i_retire[0].valid;

  // Table writes that each retired block needs
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      dir_in[k] = '0;
      btb_in[k] = '0;
      ind_in[k] = '0;
      exit_is_pred[k] = i_retire[k].pred_exit_valid &&
          (i_retire[k].pred_exit_slot == i_retire[k].exit_slot);
      exit_taken[k] = i_retire[k].exit_valid && i_retire[k].exit_taken;
      type_changed[k] = 1'b0;
      known_transfer[k] = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        actual[k][i] = i_retire[k].known[i] ? i_retire[k].types[i] : i_retire[k].pred_types[i];
        executed[k][i] = i_retire[k].exit_valid ? (slot_t'(i) <= i_retire[k].exit_slot) :
            (SLOT_CNT_W'(i) < i_retire[k].nslots);
        type_changed[k] |= i_retire[k].known[i] &&
            (i_retire[k].types[i] != i_retire[k].pred_types[i]);
        known_transfer[k] |= i_retire[k].known[i] && (i_retire[k].types[i] != SLOT_NONE);
      end
      exit_type[k] = actual[k][i_retire[k].exit_slot];
      exit_indirect[k] = exit_taken[k] && (exit_type[k] inside {SLOT_ICALL, SLOT_IJUMP});
      ind_wrong[k] = exit_indirect[k] &&
          !(exit_is_pred[k] && (i_retire[k].pred_next == i_retire[k].next));

      // Direction: a conditional slot whose lookup would change a table
      for (int i = 0; i < SLOTS; i++) begin
        dir_in[k].cond[i] = executed[k][i] && is_cond(actual[k][i]);
        dir_in[k].taken[i] = exit_taken[k] && (slot_t'(i) == i_retire[k].exit_slot);
        dir_changes[k][i] = dir_slot_changes(
          i_retire[k].pred_dir.taken[i],
          i_retire[k].pred_dir.alt_taken[i],
          i_retire[k].pred_dir.provider[i],
          i_retire[k].pred_dir.prov_ctr[i],
          i_retire[k].pred_dir.u,
          dir_in[k].taken[i]
        );
      end
      dir_in[k].valid = |(dir_in[k].cond & dir_changes[k]);
      exit_upd[k].nt_count = SLOT_CNT_W'($countones(dir_in[k].cond & ~dir_in[k].taken));
      exit_upd[k].taken = exit_taken[k];
      dir_in[k].start = i_retire[k].start;
      dir_in[k].pred_taken = i_retire[k].pred_dir.taken;
      dir_in[k].snap = i_retire[k].snap;
      dir_in[k].link = i_retire[k].pred_dir.link;

      // Target array: a new or changed slot type, or a stored target that was wrong. A wrong
      // indirect target writes the long target too when the lookup fell back on a zero one, which
      // a slot learned past a cut keeps. Replacing every wrong fallback made interp's dispatch
      // targets churn and cost it a fifth of its rate.
      btb_in[k].valid = (!i_retire[k].btb_hit && known_transfer[k]) ||
          (i_retire[k].btb_hit && type_changed[k]) ||
          (exit_taken[k] && uses_stored_target(exit_type[k]) &&
          ((exit_is_pred[k] && (i_retire[k].pred_next != i_retire[k].next)) ||
           (!exit_is_pred[k] && uses_long_target(exit_type[k])))) || (
          ind_wrong[k] && exit_is_pred[k] && !i_retire[k].ind_hit && (i_retire[k].pred_next == '0));
      btb_in[k].start = i_retire[k].start;
      btb_in[k].hit = i_retire[k].btb_hit;
      btb_in[k].way = i_retire[k].btb_way;
      btb_in[k].known = i_retire[k].known;
      btb_in[k].types = i_retire[k].types;
      btb_in[k].offsets = i_retire[k].offsets;

      if (exit_taken[k] && uses_long_target(exit_type[k])) begin
        btb_in[k].long_valid  = 1'b1;
        btb_in[k].long_target = i_retire[k].next;
        btb_in[k].long_slot   = i_retire[k].exit_slot;
      end else begin
        btb_in[k].long_valid  = i_retire[k].long_valid;
        btb_in[k].long_target = i_retire[k].long_target;
        btb_in[k].long_slot   = i_retire[k].long_slot;
      end

      // Indirect: an indirect exit that went elsewhere than predicted
      ind_in[k].valid = ind_wrong[k];
      ind_in[k].start = i_retire[k].start;
      ind_in[k].ipath = i_retire[k].snap.ipath;
      ind_in[k].target = i_retire[k].next;

      // Stack action of the exit
      commit_op[k] = exit_taken[k] ? slot_ras_op(exit_type[k]) : RAS_NONE;
    end

    // The block retired before each one, as the indirect lookup joined it
    ind_in[0].link = ind_link_of(!i_first[0], last_start_r[16:1]);
    ind_in[1].link = ind_link_of(!i_first[1], i_retire[0].start[16:1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_start_r <= '0;
    else if (accept)
      last_start_r <= i_retire[1].valid ? i_retire[1].start[16:1] : i_retire[0].start[16:1];
  end

  // Second-block targets and select entries of the block before each one
  lk_hist_updq_pair u_pair (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_retire   (i_retire),
      .i_accept   (accept),
      .i_exit_type(exit_type),
      .i_exit_upd (exit_upd),
      .o_second   (second_in),
      .o_sel      (sel_in)
  );

  // Pushes in retirement order, a block's second-target write for the block before it first
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      dir_push[k] = accept && i_retire[k].valid && dir_in[k].valid;
      ind_push[k] = accept && i_retire[k].valid && ind_in[k].valid;
      sel_push[k] = accept && i_retire[k].valid && sel_in[k].valid;
      btb_push[2*k] = accept && i_retire[k].valid && second_in[k].valid;
      btb_push[2*k+1] = accept && i_retire[k].valid && btb_in[k].valid;
    end
  end

  // An update takes the head of every queue whose table has write buffer room, in a cycle without
  // a second lookup because it reads the second block's RAM copy. Lookups are held while a queue
  // has more than HOLD_ABOVE writes, which also leaves read-free cycles for the buffers. Holding
  // from half full on cost more lookups on recurse and vm_sv39.
  assign dir_go = (dir_count != '0) && i_dir_room;
  assign btb_go = (btb_count != '0) && i_btb_room;
  assign ind_go = (ind_count != '0) && i_ind_room;
  assign crowded = (int'(dir_count) > HOLD_ABOVE) || (int'(btb_count) > HOLD_ABOVE) ||
      (int'(ind_count) > HOLD_ABOVE);
  assign issue = (dir_go || btb_go || ind_go) && !i_block && !i_pair_lookup;
  assign o_hold = crowded;

  lk_hist_updq_fifo #(
      .DEPTH (UPDQ_DEPTH),
      .WIDTH ($bits(dir_update_t)),
      .PUSHES(2)
  ) u_dir_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dir_push),
      .i_data (dir_in),
      .i_pop  (issue && dir_go),
      .o_head (dir_head),
      .o_count(dir_count)
  );

  lk_hist_updq_fifo #(
      .DEPTH (UPDQ_DEPTH),
      .WIDTH ($bits(btb_update_t)),
      .PUSHES(4)
  ) u_btb_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (btb_push),
      .i_data ({btb_in[1], second_in[1], btb_in[0], second_in[0]}),
      .i_pop  (issue && btb_go),
      .o_head (btb_head),
      .o_count(btb_count)
  );

  lk_hist_updq_fifo #(
      .DEPTH (UPDQ_DEPTH),
      .WIDTH ($bits(ind_update_t)),
      .PUSHES(2)
  ) u_ind_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ind_push),
      .i_data (ind_in),
      .i_pop  (issue && ind_go),
      .o_head (ind_head),
      .o_count(ind_count)
  );

  lk_hist_updq_fifo #(
      .DEPTH (SEL_DEPTH),
      .WIDTH (SEL_DATA_W),
      .PUSHES(2)
  ) u_sel_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (sel_push),
      .i_data (sel_in),
      .i_pop  (sel_go),
      .o_head (sel_head),
      .o_count(sel_count)
  );

  // A select write waits while the select tables hold their lookups, because the table's write
  // buffer leaves room only for the writes that the hold cannot stop
  assign sel_go = (sel_count != '0) && !i_sel_hold;

  // Update ports
  always_comb begin
    o_dir_upd       = dir_head;
    o_dir_upd.valid = issue && dir_go;
    o_btb_upd       = btb_head;
    o_btb_upd.valid = issue && btb_go;
    o_ind_upd       = ind_head;
    o_ind_upd.valid = issue && ind_go;
    o_sel_upd       = sel_write_t'(sel_head);
    o_sel_upd.valid = sel_go;
  end

  // Committed stack actions, packed toward port 0, one cycle after retirement
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      each[k].valid = accept && i_retire[k].valid && (commit_op[k] != RAS_NONE);
      each[k].op = commit_op[k];
      each[k].ret_addr = i_retire[k].start + pc_t'({i_retire[k].exit_slot, 1'b0}) + pc_t'(2);
    end
    commit[0] = each[0].valid ? each[0] : each[1];
    commit[1] = each[0].valid ? each[1] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_r <= '0;
    else commit_r <= commit;
  end

  assign o_ras_commit = commit_r;
  assign o_retired = accept;
  assign o_retired_idx = i_retire[1].valid ? i_retire[1].ftq : i_retire[0].ftq;

  assign unused_retire = ^{i_retire[0].pred_dir.tag_hit, i_retire[1].pred_dir.tag_hit};

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_issue_beside_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_pair_lookup |-> !issue)
  else $error("lk_hist_updq: update started beside a second lookup");

  a_issue_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) issue |-> !i_block)
  else $error("lk_hist_updq: update issued during the reset walk");

  a_pop_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      (o_dir_upd.valid |-> i_dir_room) and (o_btb_upd.valid |-> i_btb_room) and
      (o_ind_upd.valid |-> i_ind_room))
  else $error("lk_hist_updq: update issued to a table without write buffer room");

  c_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_hold);

  c_update_without_room :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      (dir_count != '0) && !i_dir_room && !i_pair_lookup);

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_retire[1].valid |-> i_retire[0].valid)
  else $error("lk_hist_updq: second retired block without a first");
`endif

endmodule
