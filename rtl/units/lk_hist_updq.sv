// Retire update queue. Retired blocks arrive in order, up to two a cycle, and
// each one that would change a predictor table is queued as one update. An
// update holds the tables for two cycles (read, then write), so at most one is
// issued every other cycle, and only when the lookup side lets it.
module lk_hist_updq
  import lk_pkg::*;
  import lk_hist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Retired blocks from the FTQ
    input  retire_block_t [1:0] i_retire,
    output logic                o_retire_ready,
    output logic                o_retired,
    output ftq_idx_t            o_retired_idx,
    output ras_commit_t   [1:0] o_ras_commit,

    // Arbitration against lookups
    input  logic i_block,
    input  logic i_lookup_wants,
    output logic o_issue,
    output logic o_busy,

    // Table updates
    output dir_update_t o_dir_upd,
    output btb_update_t o_btb_upd,
    output ind_update_t o_ind_upd
);

  localparam int QUEUE_PTR_W = $clog2(UPDQ_DEPTH);
  localparam int QUEUE_CNT_W = QUEUE_PTR_W + 1;

  upd_entry_t                               queue_r        [UPDQ_DEPTH];
  logic        [QUEUE_PTR_W-1:0]            head_r;
  logic        [QUEUE_PTR_W-1:0]            tail_r;
  logic        [QUEUE_CNT_W-1:0]            count_r;
  logic                                     busy_r;
  ras_commit_t [            1:0]            commit_r;

  logic                                     accept;
  upd_entry_t  [            1:0]            incoming;
  logic        [            1:0]            needs;
  logic        [            1:0]            push;
  logic        [QUEUE_CNT_W-1:0]            push_count;
  upd_entry_t                               head;
  ras_commit_t [            1:0]            commit;
  ras_commit_t [            1:0]            each;
  ras_op_e     [            1:0]            commit_op;
  slot_type_e  [            1:0][SLOTS-1:0] actual;
  logic        [            1:0][SLOTS-1:0] executed;
  logic        [            1:0][SLOTS-1:0] dir_changes;
  slot_type_e  [            1:0]            exit_type;
  logic        [            1:0]            exit_is_pred;
  logic        [            1:0]            exit_taken;
  logic        [            1:0]            type_changed;
  logic        [            1:0]            known_transfer;
  logic                                     unused_retire;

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

  // Two free places are needed to take a pair
  assign o_retire_ready = int'(count_r) <= UPDQ_DEPTH - 2;
  assign accept = o_retire_ready && i_retire[0].valid;

  // Table writes that each retired block needs
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      incoming[k] = '0;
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

      // Direction: a conditional slot whose lookup would change a table
      for (int i = 0; i < SLOTS; i++) begin
        incoming[k].cond[i] = executed[k][i] && is_cond(actual[k][i]);
        incoming[k].taken[i] = exit_taken[k] && (slot_t'(i) == i_retire[k].exit_slot);
        dir_changes[k][i] = dir_slot_changes(
          i_retire[k].pred_dir.taken[i],
          i_retire[k].pred_dir.alt_taken[i],
          i_retire[k].pred_dir.provider[i],
          i_retire[k].pred_dir.prov_ctr[i],
          i_retire[k].pred_dir.u,
          incoming[k].taken[i]
        );
      end
      incoming[k].dir = |(incoming[k].cond & dir_changes[k]);
      incoming[k].pred_taken = i_retire[k].pred_dir.taken;
      incoming[k].snap = i_retire[k].snap;

      // Target array: a new or changed slot type, or a stored target that was wrong
      incoming[k].btb = (!i_retire[k].btb_hit && known_transfer[k]) ||
          (i_retire[k].btb_hit && type_changed[k]) ||
          (exit_taken[k] && uses_stored_target(exit_type[k]) &&
          ((exit_is_pred[k] && (i_retire[k].pred_next != i_retire[k].next)) ||
           (!exit_is_pred[k] && uses_long_target(exit_type[k]))));
      incoming[k].start = i_retire[k].start;
      incoming[k].btb_hit = i_retire[k].btb_hit;
      incoming[k].btb_way = i_retire[k].btb_way;
      incoming[k].known = i_retire[k].known;
      incoming[k].types = i_retire[k].types;
      incoming[k].offsets = i_retire[k].offsets;
      if (exit_taken[k] && uses_long_target(exit_type[k])) begin
        incoming[k].long_valid  = 1'b1;
        incoming[k].long_target = i_retire[k].next;
        incoming[k].long_slot   = i_retire[k].exit_slot;
      end else begin
        incoming[k].long_valid  = i_retire[k].long_valid;
        incoming[k].long_target = i_retire[k].long_target;
        incoming[k].long_slot   = i_retire[k].long_slot;
      end

      // Indirect: an indirect exit that went elsewhere than predicted
      incoming[k].ind = exit_taken[k] && (exit_type[k] inside {SLOT_ICALL, SLOT_IJUMP}) &&
          !(exit_is_pred[k] && (i_retire[k].pred_next == i_retire[k].next));
      incoming[k].ind_target = i_retire[k].next;

      needs[k] = incoming[k].dir || incoming[k].btb || incoming[k].ind;
      push[k] = accept && i_retire[k].valid && needs[k];

      // Stack action of the exit
      commit_op[k] = exit_taken[k] ? slot_ras_op(exit_type[k]) : RAS_NONE;
    end
    push_count = QUEUE_CNT_W'(push[0]) + QUEUE_CNT_W'(push[1]);
  end

  // Lookups win unless the queue is more than half full
  assign head = queue_r[head_r];
  assign o_issue = (count_r != '0) && !busy_r && !i_block &&
      (!i_lookup_wants || (int'(count_r) > UPDQ_DEPTH / 2));
  assign o_busy = busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      busy_r  <= 1'b0;
    end else begin
      busy_r <= o_issue;
      if (o_issue) head_r <= head_r + QUEUE_PTR_W'(1);
      tail_r  <= tail_r + QUEUE_PTR_W'(push_count);
      count_r <= count_r + push_count - QUEUE_CNT_W'(o_issue);
    end
  end

  // Queue slots written through decoded enables, so the queue stays a bank of registers
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < UPDQ_DEPTH; s++) begin
      if (push[0] && (tail_r == QUEUE_PTR_W'(s))) queue_r[s] <= incoming[0];
      if (push[1] && ((tail_r + QUEUE_PTR_W'(push[0])) == QUEUE_PTR_W'(s))) begin
        queue_r[s] <= incoming[1];
      end
    end
  end

  // Update ports
  always_comb begin
    o_dir_upd.valid         = o_issue && head.dir;
    o_dir_upd.start         = head.start;
    o_dir_upd.cond          = head.cond;
    o_dir_upd.taken         = head.taken;
    o_dir_upd.snap          = head.snap;
    o_dir_upd.pred_taken    = head.pred_taken;

    o_btb_upd.valid         = o_issue && head.btb;
    o_btb_upd.start         = head.start;
    o_btb_upd.hit           = head.btb_hit;
    o_btb_upd.way           = head.btb_way;
    o_btb_upd.known         = head.known;
    o_btb_upd.types         = head.types;
    o_btb_upd.offsets       = head.offsets;
    o_btb_upd.second_valid  = 1'b0;
    o_btb_upd.second_target = '0;
    o_btb_upd.long_valid    = head.long_valid;
    o_btb_upd.long_target   = head.long_target;
    o_btb_upd.long_slot     = head.long_slot;

    o_ind_upd.valid         = o_issue && head.ind;
    o_ind_upd.start         = head.start;
    o_ind_upd.phist         = head.snap.phist;
    o_ind_upd.target        = head.ind_target;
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

  assign unused_retire = ^{i_retire[0].ind_hit, i_retire[1].ind_hit, i_retire[0].pred_dir.tag_hit,
                           i_retire[1].pred_dir.tag_hit};

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= UPDQ_DEPTH)
  else $error("lk_hist_updq: queue overflow");

  a_issue_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |=> !o_issue)
  else $error("lk_hist_updq: updates issued in consecutive cycles");

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire[1].valid |-> i_retire[0].valid)
  else $error("lk_hist_updq: second retired block without a first");
`endif

endmodule
