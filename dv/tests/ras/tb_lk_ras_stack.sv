// Return stack testbench: two actions a cycle, recovery to any block, the empty blocks of bad
// restarts and in-order commits, checked against a full copy of the speculative stack per block

module tb_lk_ras_stack;
  import lk_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int CYCLES = 40000;
  localparam int MAX_REPORTS = 10;

  // In flight: blocks of at most this many FTQ entries, and at most this many pushes
  localparam int MAX_ENTRIES = 30;
  localparam int MAX_PUSHES = RAS_NODES - 4;

  // Fewer would mean the traffic went wrong, not that the stack is right
  localparam int MIN_CHECKS = 20000;
  localparam int MIN_CALL_RETURN_PAIRS = 200;
  localparam int MIN_RECOVER_POS1 = 200;
  localparam int MIN_RECOVER_POS1_AFTER_PUSH = 50;
  localparam int MIN_COMMITTED_POPS = 100;
  localparam int MIN_COMMITS = 10000;
  localparam int MIN_BAD_RESTARTS = 400;
  localparam int MIN_BAD_RECOVERIES = 200;

  typedef pc_t stack_t[RAS_DEPTH];

  typedef struct {
    ftq_idx_t ftq;
    ras_op_e  op;
    pc_t      ret_addr;
  } block_t;

  logic               clk;
  logic               rst_n;
  ras_top_t           ras_top;
  ras_spec_op_t [1:0] spec_op;
  ras_recover_t       recover;
  ras_bad_t           bad_restart;
  ras_commit_t  [1:0] commit;

  lk_ras_ind_stack u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_ras_top(ras_top),
      .i_spec_op(spec_op),
      .i_recover    (recover),
      .i_bad_restart(bad_restart),
      .i_commit     (commit)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // Reference: the speculative stack as a whole array, and its copy before every block
  stack_t spec;
  int     spec_ptr;
  stack_t saved                   [FTQ_BLOCKS];
  int     saved_ptr               [FTQ_BLOCKS];
  block_t in_flight               [         $];
  bit     bad_block               [FTQ_BLOCKS];
  int     next_entry;
  bit     skip_check;

  int     errors;
  int     checks;
  int     call_return_pairs;
  int     recover_pos1;
  int     recover_pos1_after_push;
  int     committed_pops;
  int     commits;
  int     bad_restarts;
  int     bad_recoveries;

  function automatic int wrap(input int pos);
    return ((pos % RAS_DEPTH) + RAS_DEPTH) % RAS_DEPTH;
  endfunction

  function automatic int index_of(input ftq_idx_t ftq);
    return int'({ftq.entry, ftq.pos});
  endfunction

  function automatic void apply(input ras_op_e op, input pc_t ret_addr);
    unique case (op)
      RAS_PUSH: begin
        spec_ptr = wrap(spec_ptr + 1);
        spec[spec_ptr] = ret_addr;
      end
      RAS_POP: spec_ptr = wrap(spec_ptr - 1);
      RAS_POP_PUSH: spec[spec_ptr] = ret_addr;
      default: ;
    endcase
  endfunction

  function automatic int pushes_in_flight();
    int count = 0;
    foreach (in_flight[i]) begin
      if (in_flight[i].op inside {RAS_PUSH, RAS_POP_PUSH}) count++;
    end
    return count;
  endfunction

  function automatic int entries_in_flight();
    if (in_flight.size() == 0) return 0;
    return ((next_entry - int'(in_flight[0].ftq.entry)) % FTQ_ENTRIES + FTQ_ENTRIES) % FTQ_ENTRIES;
  endfunction

  function automatic ras_op_e random_op();
    int pick = $urandom_range(99);
    if (pick < 30) return RAS_PUSH;
    if (pick < 60) return RAS_POP;
    if (pick < 70) return RAS_POP_PUSH;
    return RAS_NONE;
  endfunction

  function automatic pc_t random_addr();
    return {$urandom(), 7'($urandom()), 1'b0};
  endfunction

  // The top three entries after the actions of every earlier cycle
  task automatic check_top();
    if (skip_check) return;
    checks++;
    for (int j = 0; j < 3; j++) begin
      if (ras_top.top[j] !== spec[wrap(spec_ptr-j)]) begin
        errors++;
        if (errors <= MAX_REPORTS) begin
          $error("top %0d is %h, expected %h (position %0d)", j, ras_top.top[j], spec[wrap(
                 spec_ptr-j)], wrap(spec_ptr - j));
        end
      end
    end
  endtask

  // One block's action: checkpoint, then the action on the copy
  function automatic ras_spec_op_t issue(input ftq_idx_t ftq, input ras_op_e op);
    ras_spec_op_t action;
    block_t       block;
    action.valid = 1'b1;
    action.ftq = ftq;
    action.op = op;
    action.ret_addr = random_addr();
    saved[index_of(ftq)] = spec;
    saved_ptr[index_of(ftq)] = spec_ptr;
    bad_block[index_of(ftq)] = 1'b0;
    if (op == RAS_POP && pushes_in_flight() == 0) committed_pops++;
    apply(op, action.ret_addr);
    block.ftq = ftq;
    block.op = op;
    block.ret_addr = action.ret_addr;
    in_flight.push_back(block);
    return action;
  endfunction

  // Empty block of a bad restart at an FTQ entry: its checkpoint is the stack as it stands after
  // this cycle's recovery, and it has no action
  function automatic ras_bad_t bad_block_at(input int entry);
    ras_bad_t bad;
    block_t   block;
    bad.valid = 1'b1;
    bad.ftq.entry = FTQ_ENTRY_W'(entry);
    bad.ftq.pos = 1'b0;
    saved[index_of(bad.ftq)] = spec;
    saved_ptr[index_of(bad.ftq)] = spec_ptr;
    bad_block[index_of(bad.ftq)] = 1'b1;
    block.ftq = bad.ftq;
    block.op = RAS_NONE;
    block.ret_addr = '0;
    in_flight.push_back(block);
    bad_restarts++;
    return bad;
  endfunction

  // In-order commits of the oldest blocks, never of a block issued this cycle
  task automatic drive_commits(input int issued_before);
    int count = $urandom_range(2);
    for (int k = 0; k < 2; k++) begin
      commit[k] = '0;
      if (k < count && in_flight.size() > 0 && issued_before > 0) begin
        block_t block = in_flight.pop_front();
        commit[k].valid = 1'b1;
        commit[k].op = block.op;
        commit[k].ret_addr = block.ret_addr;
        issued_before--;
        commits++;
      end
    end
  endtask

  task automatic drive_cycle();
    int       pick = $urandom_range(99);
    int       old_blocks = in_flight.size();
    bit       stale = skip_check;
    ftq_idx_t ftq;

    @(negedge clk);
    check_top();
    skip_check = 1'b0;
    spec_op = '0;
    recover = '0;
    bad_restart = '0;

    // Commits first, then the recovery or the new blocks, as the stack takes them
    drive_commits(old_blocks);

    if (pick < 6 && in_flight.size() > 0) begin
      int     which = $urandom_range(in_flight.size() - 1);
      block_t named;
      int     index;

      // A third of the recoveries name the youngest bad restart's block, as a trap at its fault
      // micro-op does
      if ($urandom_range(2) == 0) begin
        foreach (in_flight[i]) if (bad_block[index_of(in_flight[i].ftq)]) which = i;
      end
      named = in_flight[which];
      index = index_of(named.ftq);
      recover.valid = 1'b1;
      recover.ftq = named.ftq;
      recover.op = random_op();
      recover.ret_addr = random_addr();
      if (bad_block[index]) bad_recoveries++;
      if (named.ftq.pos) begin
        recover_pos1++;
        if (which > 0 && in_flight[which-1].op inside {RAS_PUSH, RAS_POP_PUSH} &&
            in_flight[which-1].ftq.entry == named.ftq.entry) begin
          recover_pos1_after_push++;
        end
      end
      spec = saved[index];
      spec_ptr = saved_ptr[index];
      apply(recover.op, recover.ret_addr);
      while (in_flight.size() > which + 1) void'(in_flight.pop_back());
      in_flight[which].op = recover.op;
      in_flight[which].ret_addr = recover.ret_addr;
      next_entry = (int'(named.ftq.entry) + 1) % FTQ_ENTRIES;
      skip_check = 1'b1;

      // A bad restart takes the next entry in the cycle of its own recovery, with no action. Else
      // the actions in the recovery cycle belong to squashed blocks.
      if ($urandom_range(2) == 0) begin
        bad_restart = bad_block_at(next_entry);
        next_entry = (next_entry + 1) % FTQ_ENTRIES;
      end else if ($urandom_range(1)) begin
        spec_op[0].valid = 1'b1;
        spec_op[0].op = random_op();
        spec_op[0].ret_addr = random_addr();
        spec_op[0].ftq = named.ftq;
      end
    end else if (!stale && pick < 85 && entries_in_flight() < MAX_ENTRIES &&
                 pushes_in_flight() < MAX_PUSHES) begin
      ftq.entry = FTQ_ENTRY_W'(next_entry);
      ftq.pos = 1'b0;
      spec_op[0] = issue(ftq, random_op());
      if (pick < 60) begin
        ftq.pos = 1'b1;
        spec_op[1] = issue(ftq, random_op());
        if (spec_op[0].op inside {RAS_PUSH, RAS_POP_PUSH} && spec_op[1].op == RAS_POP) begin
          call_return_pairs++;
        end
      end
      next_entry = (next_entry + 1) % FTQ_ENTRIES;
    end else if (pick >= 97 && entries_in_flight() < MAX_ENTRIES) begin
      // A held bad restart, which may follow a recovery by one cycle
      bad_restart = bad_block_at(next_entry);
      next_entry = (next_entry + 1) % FTQ_ENTRIES;
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    call_return_pairs = 0;
    recover_pos1 = 0;
    recover_pos1_after_push = 0;
    committed_pops = 0;
    commits = 0;
    bad_restarts = 0;
    bad_recoveries = 0;
    foreach (bad_block[i]) bad_block[i] = 1'b0;
    next_entry = 0;
    spec_ptr = 0;
    skip_check = 1'b0;
    foreach (spec[i]) spec[i] = '0;
    rst_n   = 1'b0;
    spec_op = '0;
    recover = '0;
    bad_restart = '0;
    commit  = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) drive_cycle();

    @(negedge clk);
    spec_op = '0;
    recover = '0;
    bad_restart = '0;
    commit  = '0;
    check_top();

    $display("[tb_lk_ras_stack] %0d checks, %0d errors, %0d commits", checks, errors, commits);
    $display(
        "[tb_lk_ras_stack] call then return in one pair %0d, recoveries at position 1 %0d (%0d after a push in position 0), pops with no push in flight %0d",
        call_return_pairs, recover_pos1, recover_pos1_after_push, committed_pops);
    if (checks < MIN_CHECKS) $error("only %0d checks", checks);
    if (commits < MIN_COMMITS) $error("only %0d commits", commits);
    if (call_return_pairs < MIN_CALL_RETURN_PAIRS) begin
      $error("only %0d call-return pairs", call_return_pairs);
    end
    if (recover_pos1 < MIN_RECOVER_POS1) $error("only %0d recoveries at position 1", recover_pos1);
    if (recover_pos1_after_push < MIN_RECOVER_POS1_AFTER_PUSH) begin
      $error("only %0d recoveries at position 1 after a push", recover_pos1_after_push);
    end
    $display("[tb_lk_ras_stack] bad restarts %0d, recoveries of their blocks %0d", bad_restarts,
             bad_recoveries);
    if (bad_restarts < MIN_BAD_RESTARTS) $error("only %0d bad restarts", bad_restarts);
    if (bad_recoveries < MIN_BAD_RECOVERIES) begin
      $error("only %0d recoveries of a bad restart's block", bad_recoveries);
    end
    if (committed_pops < MIN_COMMITTED_POPS)
      $error("only %0d pops with no push in flight", committed_pops);
    if (errors == 0) $display("[tb_lk_ras_stack] PASS");
    $finish;
  end

endmodule
