// Return stack with exact recovery.
// The committed stack is a 32-entry circular array written by retired blocks.
// Every in-flight push is a node holding its address and absolute stack
// position; nodes are allocated in program order, so the live ones are the
// sequence range [retire, alloc). A position of the speculative stack reads the
// youngest live node at that position, else the committed entry, which is the
// committed stack with the in-flight actions applied. A checkpoint is the
// position and allocation pointer before a block's action, and the empty block
// of a bad restart takes the pointers as its redirect recovers them.
module lk_ras_ind_stack
  import lk_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    output ras_top_t           o_ras_top,
    input  ras_spec_op_t [1:0] i_spec_op,
    input  ras_recover_t       i_recover,
    input  ras_bad_t           i_bad_restart,
    input  ras_commit_t  [1:0] i_commit
);

  localparam int SEQ_W = RAS_NODE_W + 1;
  localparam int PORTS = 2;
  localparam int LOOKUPS = 3;
  localparam int TOPS = 3;

  // Window around the top, offsets -4 to +2, so two actions a cycle never leave it
  localparam int WINDOW = 7;
  localparam int WINDOW_TOP = 4;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [RAS_PTR_W-1:0] ras_ptr_t;
  typedef logic [RAS_NODE_W-1:0] node_idx_t;

  typedef struct packed {
    ras_ptr_t ptr;
    seq_t     alloc;
  } checkpoint_t;

  // Committed stack
  pc_t         [ RAS_DEPTH-1:0] commit_entry_r;
  ras_ptr_t                     commit_ptr_r;
  seq_t                         retire_r;

  // Nodes and speculative pointers
  pc_t         [ RAS_NODES-1:0] node_addr_r;
  ras_ptr_t    [ RAS_NODES-1:0] node_pos_r;
  ras_ptr_t                     spec_ptr_r;
  seq_t                         alloc_r;
  pc_t         [      TOPS-1:0] top_r;
  logic                         stale_r;
  checkpoint_t [FTQ_BLOCKS-1:0] checkpoint_r;

  // Highest set bit as a one-hot, with a log-depth prefix OR
  function automatic logic [RAS_NODES-1:0] highest_one(input logic [RAS_NODES-1:0] bits);
    logic [RAS_NODES-1:0] at_or_above;
    at_or_above = bits;
    for (int shift = 1; shift < RAS_NODES; shift = shift * 2) begin
      at_or_above = at_or_above | (at_or_above >> shift);
    end
    return bits & ~(at_or_above >> 1);
  endfunction

  // Youngest live node at a position, else the committed entry. Nodes below
  // the allocation index are younger than those at or above it.
  function automatic pc_t read_view(
      input ras_ptr_t pos, input logic [RAS_NODES-1:0] live,
      input logic [RAS_NODES-1:0] below_alloc, input ras_ptr_t [RAS_NODES-1:0] node_pos,
      input pc_t [RAS_NODES-1:0] node_addr, input pc_t [RAS_DEPTH-1:0] committed);
    logic [RAS_NODES-1:0] match;
    logic [RAS_NODES-1:0] pick;
    pc_t                  value;
    for (int i = 0; i < RAS_NODES; i++) match[i] = live[i] && (node_pos[i] == pos);
    pick  = ((match & below_alloc) != '0) ? highest_one(match & below_alloc) : highest_one(match);
    value = '0;
    for (int i = 0; i < RAS_NODES; i++) value = value | ({PC_W{pick[i]}} & node_addr[i]);
    return (match != '0) ? value : committed[pos];
  endfunction

  // Live nodes: the circular range [retire, alloc). Both masks are registered
  // from the next pointers, which keeps the pointer compares off the search.
  seq_t                 live_count;
  logic [RAS_NODES-1:0] live;
  logic [RAS_NODES-1:0] below_alloc;
  logic [RAS_NODES-1:0] live_nxt;
  logic [RAS_NODES-1:0] below_alloc_nxt;
  seq_t                 alloc_nxt;
  seq_t                 retire_nxt;

  assign live_count = alloc_r - retire_r;

  always_comb begin
    logic [RAS_NODES-1:0] at_retire;
    seq_t                 count;
    count = alloc_nxt - retire_nxt;
    for (int i = 0; i < RAS_NODES; i++) begin
      at_retire[i] = node_idx_t'(i) >= retire_nxt[RAS_NODE_W-1:0];
      below_alloc_nxt[i] = node_idx_t'(i) < alloc_nxt[RAS_NODE_W-1:0];
    end
    if (count[RAS_NODE_W]) begin
      live_nxt = '1;
    end else if (retire_nxt[RAS_NODE_W-1:0] <= alloc_nxt[RAS_NODE_W-1:0]) begin
      live_nxt = at_retire & below_alloc_nxt;
    end else begin
      live_nxt = at_retire | below_alloc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live <= '0;
      below_alloc <= '0;
    end else begin
      live <= live_nxt;
      below_alloc <= below_alloc_nxt;
    end
  end

  // Lookups: the whole top after a recovery, else the two entries under the
  // window. Their positions are registered to keep the pointer's fan-out off
  // the search.
  ras_ptr_t [LOOKUPS-1:0] lookup_pos_r;
  pc_t      [LOOKUPS-1:0] lookup;

  always_comb begin
    for (int j = 0; j < LOOKUPS; j++) begin
      lookup[j] =
          read_view(lookup_pos_r[j], live, below_alloc, node_pos_r, node_addr_r, commit_entry_r);
    end
  end

  // Speculative actions and recovery
  ras_ptr_t                spec_ptr_nxt;
  pc_t         [ TOPS-1:0] top_nxt;
  logic        [PORTS-1:0] node_we;
  node_idx_t   [PORTS-1:0] node_wr_idx;
  ras_ptr_t    [PORTS-1:0] node_wr_pos;
  pc_t         [PORTS-1:0] node_wr_addr;
  logic        [PORTS-1:0] checkpoint_we;
  ftq_idx_t    [PORTS-1:0] checkpoint_wr_idx;
  checkpoint_t [PORTS-1:0] checkpoint_wr;
  checkpoint_t             restored;
  checkpoint_t             recovered;

  assign restored = checkpoint_r[i_recover.ftq];

  always_comb begin
    pc_t [WINDOW-1:0] window;
    int               offset;
    int               allocated;

    spec_ptr_nxt = spec_ptr_r;
    alloc_nxt = alloc_r;
    top_nxt = top_r;
    node_we = '0;
    node_wr_idx = '0;
    node_wr_pos = '0;
    node_wr_addr = '0;
    checkpoint_we = '0;
    checkpoint_wr_idx = '0;
    checkpoint_wr = '0;
    recovered.ptr = spec_ptr_r;
    recovered.alloc = alloc_r;
    window = '0;
    offset = 0;
    allocated = 0;

    if (i_recover.valid) begin
      // Actions in the recovery cycle belong to squashed blocks and are dropped
      spec_ptr_nxt = restored.ptr;
      alloc_nxt = restored.alloc;
      unique case (i_recover.op)
        RAS_PUSH: begin
          spec_ptr_nxt = restored.ptr + RAS_PTR_W'(1);
          alloc_nxt = restored.alloc + SEQ_W'(1);
          node_we[0] = 1'b1;
          node_wr_idx[0] = restored.alloc[RAS_NODE_W-1:0];
          node_wr_pos[0] = spec_ptr_nxt;
          node_wr_addr[0] = i_recover.ret_addr;
        end
        RAS_POP: spec_ptr_nxt = restored.ptr - RAS_PTR_W'(1);
        RAS_POP_PUSH: begin
          alloc_nxt = restored.alloc + SEQ_W'(1);
          node_we[0] = 1'b1;
          node_wr_idx[0] = restored.alloc[RAS_NODE_W-1:0];
          node_wr_pos[0] = restored.ptr;
          node_wr_addr[0] = i_recover.ret_addr;
        end
        default: ;
      endcase
      recovered.ptr   = spec_ptr_nxt;
      recovered.alloc = alloc_nxt;
    end else begin
      if (stale_r) begin
        for (int j = 0; j < TOPS; j++) window[WINDOW_TOP-j] = lookup[j];
      end else begin
        for (int j = 0; j < TOPS; j++) window[WINDOW_TOP-j] = top_r[j];
        for (int j = 0; j < LOOKUPS - 1; j++) window[WINDOW_TOP-TOPS-j] = lookup[j];
      end

      for (int k = 0; k < PORTS; k++) begin
        if (i_spec_op[k].valid) begin
          checkpoint_we[k] = 1'b1;
          checkpoint_wr_idx[k] = i_spec_op[k].ftq;
          checkpoint_wr[k].ptr = spec_ptr_r + RAS_PTR_W'(offset);
          checkpoint_wr[k].alloc = alloc_r + SEQ_W'(allocated);
          if (i_spec_op[k].op inside {RAS_PUSH, RAS_POP_PUSH}) begin
            if (i_spec_op[k].op == RAS_PUSH) offset = offset + 1;
            window[WINDOW_TOP+offset] = i_spec_op[k].ret_addr;
            node_we[k] = 1'b1;
            node_wr_idx[k] = alloc_r[RAS_NODE_W-1:0] + RAS_NODE_W'(allocated);
            node_wr_pos[k] = spec_ptr_r + RAS_PTR_W'(offset);
            node_wr_addr[k] = i_spec_op[k].ret_addr;
            allocated = allocated + 1;
          end else if (i_spec_op[k].op == RAS_POP) begin
            offset = offset - 1;
          end
        end
      end

      spec_ptr_nxt = spec_ptr_r + RAS_PTR_W'(offset);
      alloc_nxt = alloc_r + SEQ_W'(allocated);
      for (int j = 0; j < TOPS; j++) top_nxt[j] = window[WINDOW_TOP+offset-j];
    end
  end

  // Retired actions, in order. They are taken a cycle late, which changes no
  // view because a retiring node and its committed entry hold the same address.
  ras_commit_t [PORTS-1:0] commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= '0;
    end else begin
      commit_r <= i_commit;
    end
  end

  ras_ptr_t             commit_ptr_nxt;
  logic     [PORTS-1:0] commit_we;
  ras_ptr_t [PORTS-1:0] commit_wr_pos;

  always_comb begin
    ras_ptr_t ptr;
    int       retired;
    ptr = commit_ptr_r;
    retired = 0;
    commit_we = '0;
    commit_wr_pos = '0;
    for (int k = 0; k < PORTS; k++) begin
      if (commit_r[k].valid) begin
        unique case (commit_r[k].op)
          RAS_PUSH: begin
            ptr = ptr + RAS_PTR_W'(1);
            commit_we[k] = 1'b1;
            commit_wr_pos[k] = ptr;
            retired = retired + 1;
          end
          RAS_POP: ptr = ptr - RAS_PTR_W'(1);
          RAS_POP_PUSH: begin
            commit_we[k] = 1'b1;
            commit_wr_pos[k] = ptr;
            retired = retired + 1;
          end
          default: ;
        endcase
      end
    end
    commit_ptr_nxt = ptr;
    retire_nxt = retire_r + SEQ_W'(retired);
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ptr_r <= '0;
      retire_r <= '0;
      spec_ptr_r <= '0;
      alloc_r <= '0;
      top_r <= '0;
      stale_r <= 1'b0;
      for (int j = 0; j < LOOKUPS; j++) lookup_pos_r[j] <= -RAS_PTR_W'(j + TOPS);
    end else begin
      commit_ptr_r <= commit_ptr_nxt;
      retire_r <= retire_nxt;
      spec_ptr_r <= spec_ptr_nxt;
      alloc_r <= alloc_nxt;
      top_r <= top_nxt;
      stale_r <= i_recover.valid;
      for (int j = 0; j < LOOKUPS; j++) begin
        lookup_pos_r[j] <= i_recover.valid ? spec_ptr_nxt - RAS_PTR_W'(j) :
            spec_ptr_nxt - RAS_PTR_W'(j + TOPS);
      end
    end
  end

  // Committed entries, zero after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_entry_r <= '0;
    end else begin
      for (int k = 0; k < PORTS; k++) begin
        if (commit_we[k]) commit_entry_r[commit_wr_pos[k]] <= commit_r[k].ret_addr;
      end
    end
  end

  // Node and checkpoint contents are read only while live or saved
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PORTS; k++) begin
      if (node_we[k]) begin
        node_addr_r[node_wr_idx[k]] <= node_wr_addr[k];
        node_pos_r[node_wr_idx[k]]  <= node_wr_pos[k];
      end
      if (checkpoint_we[k]) checkpoint_r[checkpoint_wr_idx[k]] <= checkpoint_wr[k];
    end

    // A bad restart's empty block gets no action from P2, so we save the pointers
    // as its redirect recovers them (or as they stand, for a held restart). A trap
    // at its fault micro-op restores them.
    if (i_bad_restart.valid) checkpoint_r[i_bad_restart.ftq] <= recovered;
  end

  assign o_ras_top.top = top_r;

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  logic [FTQ_BLOCKS-1:0] saved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saved_r <= '0;
    end else begin
      for (int k = 0; k < PORTS; k++) begin
        if (checkpoint_we[k]) saved_r[checkpoint_wr_idx[k]] <= 1'b1;
      end
      if (i_bad_restart.valid) saved_r[i_bad_restart.ftq] <= 1'b1;
    end
  end

  // Whole speculative stack by position
  pc_t [RAS_DEPTH-1:0] stack_view;

  always_comb begin
    for (int p = 0; p < RAS_DEPTH; p++) begin
      stack_view[p] =
          read_view(ras_ptr_t'(p), live, below_alloc, node_pos_r, node_addr_r, commit_entry_r);
    end
  end

  a_node_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) live_count <= SEQ_W'(RAS_NODES))
  else $error("lk_ras_ind_stack: %0d live nodes", live_count);

  a_pointers_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) !$isunknown(
      {commit_ptr_r, retire_r, spec_ptr_r, alloc_r, stale_r}
  ))
  else $error("lk_ras_ind_stack: pointer unknown");

  a_restore_saved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_recover.valid |-> saved_r[i_recover.ftq])
  else $error("lk_ras_ind_stack: recovery of block %0d without a checkpoint", i_recover.ftq);

  a_no_action_after_recover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) stale_r && !i_recover.valid |-> !i_spec_op[0].valid &&
      !i_spec_op[1].valid)
  else $error("lk_ras_ind_stack: stack action in the cycle after a recovery");

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_spec_op[1].valid |-> i_spec_op[0].valid &&
      i_spec_op[0].ftq != i_spec_op[1].ftq)
  else $error("lk_ras_ind_stack: block 1 action without block 0");

  a_bad_restart_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_bad_restart.valid |->
      !i_spec_op[0].valid && !i_spec_op[1].valid && !i_bad_restart.ftq.pos &&
      !(i_recover.valid && i_recover.ftq == i_bad_restart.ftq))
  else
    $error(
        "lk_ras_ind_stack: bad restart of block %0d with a stack action or its own recovery",
        i_bad_restart.ftq
    );

  // The empty block's checkpoint must be the stack that follows its cycle
  ftq_idx_t bad_idx_r;

  always_ff @(posedge i_clk) bad_idx_r <= i_bad_restart.ftq;

  a_bad_restart_saved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_bad_restart.valid |=>
      checkpoint_r[bad_idx_r] == {spec_ptr_r, alloc_r})
  else $error("lk_ras_ind_stack: checkpoint of bad restart %0d differs from the stack", bad_idx_r);

  a_commit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_commit[1].valid |-> i_commit[0].valid)
  else $error("lk_ras_ind_stack: second commit without the first");

  // The registered top must always equal the view read from the nodes
  for (genvar j = 0; j < TOPS; j++) begin : g_top_check
    a_top_matches_view :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) !stale_r |-> top_r[j] == read_view(
        spec_ptr_r - RAS_PTR_W'(j), live, below_alloc, node_pos_r, node_addr_r, commit_entry_r
    ))
    else $error("lk_ras_ind_stack: top %0d differs from the stack view", j);
  end
`endif

endmodule
