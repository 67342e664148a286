// Synthetic program, golden executor and committed-path history for the predictor testbench
package tb_pred_pkg;
  import lk_pkg::*;

  typedef enum int {
    K_PLAIN,
    K_COND,
    K_JAL,
    K_JALR,
    K_MRET
  } kind_e;

  localparam int MAX_CHOICES = 8;
  localparam int HIST_BITS = 256;

  typedef struct {
    pc_t        pc;
    int         len;
    kind_e      kind;
    int         rd;
    int         rs1;
    slot_type_e stype;
    ras_op_e    ras;
    pc_t        target;
    pc_t        choices[MAX_CHOICES];
    int         nchoices;
    int         period;
    bit [63:0]  pattern;
  } prog_inst_t;

  // Committed-path state: global history, path history and return stack
  typedef struct {
    logic [HIST_BITS-1:0] ghist;
    logic [PHIST_W-1:0]   phist;
    logic [IPATH_W-1:0]   ipath;
    pc_t                  ras[RAS_DEPTH];
    int                   ptr;
  } hstate_t;

  function automatic bit is_link(int r);
    return r == 1 || r == 5;
  endfunction

  function automatic slot_type_e cond_class(pc_t last_half, pc_t target);
    line_t delta;
    delta = target[PC_W-1:LINE_OFF_W] - last_half[PC_W-1:LINE_OFF_W];
    case (delta)
      '1: return SLOT_COND_PREV;
      line_t'(0): return SLOT_COND_SAME;
      line_t'(1): return SLOT_COND_NEXT;
      line_t'(2): return SLOT_COND_NEXT2;
      default: return SLOT_COND_LONG;
    endcase
  endfunction

  function automatic void hs_reset(ref hstate_t s);
    s.ghist = '0;
    s.phist = '0;
    s.ipath = '0;
    s.ptr   = 0;
    foreach (s.ras[i]) s.ras[i] = '0;
  endfunction

  // One executed instruction: a 0 for a not-taken conditional, a 1 and two target bits for a
  // taken transfer, then its stack action
  function automatic void hs_apply(ref hstate_t s, input bit cond, input bit taken,
                                   input pc_t target, input ras_op_e ras, input pc_t ret_addr);
    if (taken) begin
      s.ghist = {s.ghist[HIST_BITS-2:0], 1'b1};
      s.phist = {s.phist[PHIST_W-3:0], target[2:1]};
      s.ipath = {s.ipath[IPATH_W-2:0], 1'b0} ^ IPATH_W'(target[8:1] ^ target[16:9]);
    end else if (cond) begin
      s.ghist = {s.ghist[HIST_BITS-2:0], 1'b0};
    end
    case (ras)
      RAS_PUSH: begin
        s.ptr = (s.ptr + 1) & (RAS_DEPTH - 1);
        s.ras[s.ptr] = ret_addr;
      end
      RAS_POP: s.ptr = (s.ptr + RAS_DEPTH - 1) & (RAS_DEPTH - 1);
      RAS_POP_PUSH: s.ras[s.ptr] = ret_addr;
      default: ;
    endcase
  endfunction

  function automatic logic [15:0] fold(logic [HIST_BITS-1:0] h, int len, int width);
    logic [15:0] result;
    result = '0;
    for (int b = 0; b < len; b++) result[b%width] ^= h[b];
    return result;
  endfunction

  function automatic hist_snap_t hs_snap(hstate_t s);
    hist_snap_t snap;
    snap = '0;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      snap.fold_idx[t]  = TAGE_IDX_W'(fold(s.ghist, TAGE_HIST_LEN[t], TAGE_IDX_W));
      snap.fold_tag[t]  = TAGE_TAG_W'(fold(s.ghist, TAGE_HIST_LEN[t], TAGE_TAG_W));
      snap.fold_tag2[t] = (TAGE_TAG_W - 1)'(fold(s.ghist, TAGE_HIST_LEN[t], TAGE_TAG_W - 1));
    end
    snap.phist = s.phist;
    snap.ipath = s.ipath;
    return snap;
  endfunction

  function automatic ras_top_t hs_top(hstate_t s);
    ras_top_t top;
    for (int i = 0; i < 3; i++) top.top[i] = s.ras[(s.ptr+RAS_DEPTH-i)&(RAS_DEPTH-1)];
    return top;
  endfunction

  // Program image, one instruction per start address
  class tb_program;
    prog_inst_t insts   [   $];
    int         at_start[pc_t];
    int         at_end  [pc_t];
    pc_t        cursor;

    function void org(pc_t pc);
      cursor = pc;
    endfunction

    function int emit(int len, kind_e kind, int rd = 0, int rs1 = 0, pc_t target = '0);
      prog_inst_t inst;
      inst.pc       = cursor;
      inst.len      = len;
      inst.kind     = kind;
      inst.rd       = rd;
      inst.rs1      = rs1;
      inst.target   = target;
      inst.nchoices = 0;
      inst.period   = 1;
      inst.pattern  = '0;
      inst.stype    = SLOT_NONE;
      inst.ras      = RAS_NONE;
      foreach (inst.choices[i]) inst.choices[i] = '0;
      insts.push_back(inst);
      cursor = cursor + pc_t'(2 * len);
      return insts.size() - 1;
    endfunction

    function int plain(int len);
      return emit(len, K_PLAIN);
    endfunction

    function int cond(int len, pc_t target, int period, bit [63:0] pattern);
      int i;
      i = emit(len, K_COND, 0, 0, target);
      insts[i].period = period;
      insts[i].pattern = pattern;
      return i;
    endfunction

    function int jal(int len, int rd, pc_t target);
      return emit(len, K_JAL, rd, 0, target);
    endfunction

    function int jalr(int len, int rd, int rs1);
      return emit(len, K_JALR, rd, rs1);
    endfunction

    function void add_choice(int i, pc_t target);
      insts[i].choices[insts[i].nchoices] = target;
      insts[i].nchoices++;
    endfunction

    // Slot types and address maps, once every target is known
    function void finalize();
      at_start.delete();
      at_end.delete();
      foreach (insts[i]) begin
        pc_t last_half;
        last_half = insts[i].pc + pc_t'(2 * insts[i].len - 2);
        case (insts[i].kind)
          K_COND:  insts[i].stype = cond_class(last_half, insts[i].target);
          K_JAL: begin
            insts[i].stype = is_link(insts[i].rd) ? SLOT_CALL : SLOT_JUMP;
            insts[i].ras   = is_link(insts[i].rd) ? RAS_PUSH : RAS_NONE;
          end
          K_JALR: begin
            bit rd_link;
            bit rs1_link;
            rd_link  = is_link(insts[i].rd);
            rs1_link = is_link(insts[i].rs1);
            if (rd_link && (!rs1_link || insts[i].rd == insts[i].rs1)) begin
              insts[i].stype = SLOT_ICALL;
              insts[i].ras   = RAS_PUSH;
            end else if (!rd_link && rs1_link) begin
              insts[i].stype = SLOT_RET;
              insts[i].ras   = RAS_POP;
            end else if (rd_link && rs1_link) begin
              insts[i].stype = SLOT_CORET;
              insts[i].ras   = RAS_POP_PUSH;
            end else begin
              insts[i].stype = SLOT_IJUMP;
              insts[i].ras   = RAS_NONE;
            end
          end
          default: insts[i].stype = SLOT_NONE;
        endcase
        if (at_start.exists(insts[i].pc)) $fatal(1, "two instructions at %h", insts[i].pc);
        at_start[insts[i].pc] = i;
        at_end[last_half] = i;
      end
    endfunction

    // What the aligner finds at a halfword: the program's instruction, else a 16-bit plain one
    function prog_inst_t decode(pc_t pc);
      prog_inst_t inst;
      if (at_start.exists(pc)) return insts[at_start[pc]];
      inst.pc       = pc;
      inst.len      = 1;
      inst.kind     = K_PLAIN;
      inst.rd       = 0;
      inst.rs1      = 0;
      inst.stype    = SLOT_NONE;
      inst.ras      = RAS_NONE;
      inst.target   = '0;
      inst.nchoices = 0;
      inst.period   = 1;
      inst.pattern  = '0;
      foreach (inst.choices[i]) inst.choices[i] = '0;
      return inst;
    endfunction
  endclass

  // Executes the program along the committed path
  class tb_golden;
    tb_program prog;
    pc_t       pc;
    pc_t       epc;
    bit        in_handler;
    int        counts[int];
    pc_t       stack       [$];

    function new(tb_program image);
      prog = image;
    endfunction

    function void reset(pc_t start);
      pc = start;
      stack.delete();
      counts.delete();
      in_handler = 1'b0;
    endfunction

    // Trap at the current point: the next instruction is the vector, mret comes back here
    function void trap(pc_t vector);
      epc = pc;
      pc = vector;
      in_handler = 1'b1;
    endfunction

    // Execute the instruction at pc
    function bit step(output bit taken, output pc_t next, output bit is_mret);
      prog_inst_t inst;
      int         idx;
      int         count;
      taken   = 1'b0;
      is_mret = 1'b0;
      if (!prog.at_start.exists(pc)) return 1'b0;
      idx = prog.at_start[pc];
      inst = prog.insts[idx];
      count = counts.exists(idx) ? counts[idx] : 0;
      counts[idx] = count + 1;
      next = pc + pc_t'(2 * inst.len);
      case (inst.kind)
        K_COND: begin
          taken = inst.pattern[count%inst.period];
          if (taken) next = inst.target;
        end
        K_JAL: begin
          taken = 1'b1;
          next  = inst.target;
        end
        K_JALR: begin
          taken = 1'b1;
          if (inst.ras == RAS_POP || inst.ras == RAS_POP_PUSH) begin
            if (stack.size() == 0) return 1'b0;
            next = stack.pop_back();
          end else begin
            next = inst.choices[(count*3+count/4)%inst.nchoices];
          end
        end
        K_MRET: begin
          is_mret = 1'b1;
          next = epc;
          in_handler = 1'b0;
        end
        default: ;
      endcase
      if (inst.ras == RAS_PUSH || inst.ras == RAS_POP_PUSH)
        stack.push_back(pc + pc_t'(2 * inst.len));
      pc = next;
      return 1'b1;
    endfunction
  endclass

  // Program layout
  localparam pc_t ENTRY_PC = 40'h00_8000_0000;
  localparam pc_t VECTOR_PC = 40'h00_8000_0080;
  localparam pc_t MAIN_PC = 40'h00_8000_0200;
  localparam pc_t FUNC_PC = 40'h00_8000_3000;
  localparam pc_t REC_PC = 40'h00_8000_5000;
  localparam pc_t ALIAS_PC = 40'h00_8000_6000;
  // Flipping these bits keeps both the target-array set and tag
  localparam pc_t ALIAS_FLIP = 40'h00_0080_0802;
  // Tagged-table gadget, two copies each entered by a trap and left by mret. The late block of
  // the second copy starts TAGE_FLIP away from the first's, which keeps every tagged index and
  // changes the tags.
  localparam pc_t TAGE_PC = 40'h00_8000_9000;
  localparam pc_t TAGE_X_PC = 40'h00_8000_9800;
  localparam pc_t TAGE_LATE_PC = 40'h00_8000_8100;
  localparam pc_t TAGE_TAIL_PC = 40'h00_8000_8040;
  localparam pc_t TAGE_FLIP = 40'h00_0000_0802;
  localparam int TAGE_FILL_TRIPS = 40;
  localparam int TAGE_NEAR_TRIPS = 14;
  localparam int TAGE_ROUNDS = 32;
  localparam int TAGE_PERIOD = 61;
  localparam bit [63:0] TAGE_SEED = 64'h5eed_7a6e_0000_0001;
  // Aging gadget: block Y and its alias X = Y ^ TAGE_FLIP, each reached through its own copy
  // of three counted loops, so both are looked up with one history and share one entry in every
  // tagged table. The X path starts AGE_X_PATH past the Y path, which keeps the block layout.
  localparam pc_t AGE_PC = 40'h00_8000_b000;
  localparam pc_t AGE_X_PATH = 40'h00_0000_0400;
  localparam pc_t AGE_JOIN_PC = 40'h00_8000_b800;
  localparam pc_t AGE_Y_PC = 40'h00_8000_c100;
  localparam int AGE_LOOPS = 3;
  localparam int AGE_LOOP_TRIPS = 60;
  localparam int AGE_ROUNDS = 48;
  // Jumps between the loops and the block, so that the loop exit's redirect, taken or not,
  // leaves the block's lookup the same snapshot and link
  localparam int AGE_HOPS = 3;
  localparam pc_t AGE_HOP_PC = 40'h00_0000_0100;
  localparam int NUM_FUNCS = 8;
  localparam int REC_DEPTH = 39;

  // Random program generator
  class tb_program_gen;
    tb_program        prog;
    pc_t              func_entry   [NUM_FUNCS];
    int               func_link    [NUM_FUNCS];
    pc_t              leaf_entry;
    int               fixups       [        $];
    int               alias_count;
    bit        [63:0] gadget_state;

    function new(tb_program image);
      prog = image;
      alias_count = 0;
      gadget_state = TAGE_SEED;
      void'($value$plusargs("TAGE_SEED=%h", gadget_state));
    endfunction

    function int rand_len();
      return ($urandom_range(0, 9) < 6) ? 1 : 2;
    endfunction

    function void straight(int lo, int hi);
      repeat ($urandom_range(lo, hi)) void'(prog.plain(rand_len()));
    endfunction

    function bit [63:0] rand_pattern(int period);
      bit [63:0] pattern;
      pattern = {$urandom(), $urandom()};
      if (period == 1) pattern[0] = 1'($urandom_range(0, 1));
      return pattern;
    endfunction

    // Forward conditional over a body
    function void if_block();
      int br;
      int period;
      period = ($urandom_range(0, 3) == 0) ? 1 : $urandom_range(2, 7);
      br = prog.cond(rand_len(), '0, period, rand_pattern(period));
      if ($urandom_range(0, 7) == 0) straight(30, 60);
      else straight(1, 6);
      prog.insts[br].target = prog.cursor;
    endfunction

    // Backward conditional with a trip count
    function void loop_block(int depth);
      pc_t top;
      int  trips;
      top   = prog.cursor;
      trips = $urandom_range(2, 6);
      straight(1, 5);
      if (depth < 2 && $urandom_range(0, 2) == 0) if_block();
      straight(0, 3);
      void'(prog.cond(rand_len(), top, trips, ~(64'd1 << (trips - 1))));
    endfunction

    function void switch_block();
      int jr;
      int ncase;
      int joins [$];
      ncase = $urandom_range(2, 4);
      jr = prog.jalr(1, 6, 7);
      for (int c = 0; c < ncase; c++) begin
        prog.add_choice(jr, prog.cursor);
        straight(1, 4);
        joins.push_back(prog.jal(rand_len(), 0, '0));
      end
      foreach (joins[j]) prog.insts[joins[j]].target = prog.cursor;
    endfunction

    function void call_block(int lowest);
      int f;
      f = $urandom_range(lowest, NUM_FUNCS - 1);
      void'(prog.jal(2, func_link[f], func_entry[f]));
    endfunction

    function void icall_block(int lowest);
      int call;
      int n;
      call = prog.jalr($urandom_range(1, 2), 1, 6);
      n = $urandom_range(2, 4);
      for (int c = 0; c < n; c++) begin
        int f;
        do f = $urandom_range(lowest, NUM_FUNCS - 1); while (func_link[f] != 1);
        prog.add_choice(call, func_entry[f]);
      end
    endfunction

    // Block A ends at its first instruction, a jump. Block B = A ^ ALIAS_FLIP hits A's
    // target-array entry: a plain first instruction gives a false exit, a jump a wrong target,
    // a call a wrong stack action.
    function void alias_pair(int len, int b_kind);
      pc_t a;
      pc_t b;
      pc_t to_b_pc;
      int  a_exit;
      int  b_first;
      pc_t b_back;
      a = ALIAS_PC + pc_t'(64 * alias_count + 2 * len);
      b = a ^ ALIAS_FLIP;
      alias_count++;
      void'(prog.jal(2, 0, a));
      to_b_pc = prog.cursor;
      prog.org(a);
      a_exit = prog.jal(len, 0, '0);
      void'(prog.plain(1));
      prog.insts[a_exit].target = prog.cursor;
      void'(prog.plain(1));
      void'(prog.jal(2, 0, to_b_pc));
      prog.org(to_b_pc);
      void'(prog.jal(2, 0, b));
      b_back = prog.cursor;
      prog.org(b);
      case (b_kind)
        0: void'(prog.plain(len));
        1: begin
          b_first = prog.jal(len, 0, '0);
          void'(prog.plain(2));
          prog.insts[b_first].target = prog.cursor;
        end
        default: void'(prog.jal(2, 1, leaf_entry));
      endcase
      straight(2, 4);
      void'(prog.jal(2, 0, b_back));
      prog.org(b_back);
    endfunction

    function void segment(int depth, int lowest_callee);
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 25) straight(1, 8);
      else if (pick < 45) if_block();
      else if (pick < 60) loop_block(depth);
      else if (pick < 67) switch_block();
      else if (pick < 72) begin
        int j;
        j = prog.jal(1, 0, '0);
        straight(1, 3);
        prog.insts[j].target = prog.cursor;
      end else if (lowest_callee < NUM_FUNCS && pick < 88) call_block(lowest_callee);
      else if (lowest_callee < NUM_FUNCS && pick < 94) icall_block(lowest_callee);
      else straight(1, 4);
    endfunction

    // Loop of one backward conditional taken trips-1 times, then falling through
    function void fill_loop(int trips);
      pc_t top;
      top = prog.cursor;
      void'(prog.plain(1));
      void'(prog.cond(1, top, trips, ~(64'd1 << (trips - 1))));
    endfunction

    // Forward conditional over one plain instruction, with a random pattern
    function void tage_cond(bit [63:0] pattern);
      int br;
      br = prog.cond(2, '0, TAGE_PERIOD, pattern);
      void'(prog.plain(1));
      prog.insts[br].target = prog.cursor;
    endfunction

    // One copy: three conditionals with random patterns (early, mid and near), then a late
    // block whose three conditionals repeat the near, mid and early outcomes in that order.
    // 80 history bits of loops follow the early one and 14 the mid one, so the late block's
    // first conditional can be learned by every tagged table, its second by T2 to T4 and its
    // third by T4 only. All three share one entry per table, so the tables hold useful entries
    // that the other copy, aliased onto the same indices, has to age before it can allocate.
    // The copy loops TAGE_ROUNDS times and returns by mret.
    function void tage_copy(pc_t copy_pc, pc_t late_pc, pc_t tail_pc);
      bit [63:0] pattern[3];
      int        late   [3];
      // The draws are kept so that the rest of the program stays as it was
      foreach (pattern[k]) begin
        void'(rand_pattern(TAGE_PERIOD));
        pattern[k] = gadget_pattern();
      end
      prog.org(copy_pc);
      tage_cond(pattern[0]);
      fill_loop(TAGE_FILL_TRIPS);
      fill_loop(TAGE_FILL_TRIPS);
      tage_cond(pattern[1]);
      fill_loop(TAGE_NEAR_TRIPS);
      tage_cond(pattern[2]);
      void'(prog.jal(2, 0, late_pc));
      prog.org(late_pc);
      foreach (late[k]) begin
        late[k] = prog.cond(2, '0, TAGE_PERIOD, pattern[2-k]);
        void'(prog.plain(1));
      end
      foreach (late[k]) prog.insts[late[k]].target = prog.cursor;
      void'(prog.jal(2, 0, tail_pc));
      prog.org(tail_pc);
      void'(prog.cond(2, copy_pc, TAGE_ROUNDS, ~(64'd1 << (TAGE_ROUNDS - 1))));
      void'(prog.emit(2, K_MRET));
    endfunction

    // Patterns of the gadget come from a generator of its own, not from the simulator's random
    // stream, so that every simulator builds the same gadget
    function bit [63:0] gadget_pattern();
      gadget_state ^= gadget_state << 13;
      gadget_state ^= gadget_state >> 7;
      gadget_state ^= gadget_state << 17;
      return gadget_state;
    endfunction

    // Rounds run Y four times, then X twice. Y's conditional goes N six times, T four times and
    // N twice, and X's two conditionals follow patterns of 12 and 6 passes. This leaves Y's
    // entries useful in all four tables when X misses with the base table as provider, so the
    // allocation ages u from T1 up. age_rules.py steps the table rules over these patterns: two
    // agings in each of T1 to T3 from a clean start, and at least one from every random start
    // state of the base counters and of foreign entries it tried.
    function void age_path(pc_t path_pc, pc_t block_pc);
      prog.org(path_pc);
      for (int k = 0; k < AGE_LOOPS; k++) fill_loop(AGE_LOOP_TRIPS);
      for (int h = 0; h < AGE_HOPS; h++) begin
        void'(prog.jal(2, 0, path_pc + AGE_HOP_PC + pc_t'(64 * h)));
        prog.org(path_pc + AGE_HOP_PC + pc_t'(64 * h));
      end
      void'(prog.jal(2, 0, block_pc));
    endfunction

    function void age_gadget();
      pc_t x_pc;
      x_pc = AGE_Y_PC ^ TAGE_FLIP;
      prog.org(AGE_PC);
      void'(prog.cond(2, AGE_PC + AGE_X_PATH + 4, 6, 64'h30));
      age_path(AGE_PC + 4, AGE_Y_PC);
      age_path(AGE_PC + AGE_X_PATH + 4, x_pc);

      prog.org(AGE_Y_PC);
      void'(prog.cond(2, AGE_JOIN_PC, 12, 64'h3c0));
      void'(prog.plain(1));
      void'(prog.jal(2, 0, AGE_JOIN_PC));
      prog.org(x_pc);
      void'(prog.cond(2, AGE_JOIN_PC, 12, 64'hd09));
      void'(prog.cond(2, AGE_JOIN_PC, 6, 64'h24));
      void'(prog.plain(1));
      void'(prog.jal(2, 0, AGE_JOIN_PC));

      prog.org(AGE_JOIN_PC);
      void'(prog.cond(2, AGE_PC, AGE_ROUNDS, ~(64'd1 << (AGE_ROUNDS - 1))));
      void'(prog.emit(2, K_MRET));
    endfunction

    function void tage_gadget();
      pc_t late_x;
      late_x = TAGE_LATE_PC ^ TAGE_FLIP;
      tage_copy(TAGE_PC, TAGE_LATE_PC, TAGE_TAIL_PC);
      tage_copy(TAGE_X_PC, late_x, TAGE_TAIL_PC + 40'h40);
    endfunction

    function void build();
      int ret;
      prog.insts.delete();

      // Function entries first, so calls know their targets
      for (int f = 0; f < NUM_FUNCS; f++) func_link[f] = (f % 3 == 2) ? 5 : 1;
      prog.org(FUNC_PC);
      for (int f = NUM_FUNCS - 1; f >= 0; f--) begin
        prog.org(prog.cursor + pc_t'(2 * $urandom_range(0, 7)));
        func_entry[f] = prog.cursor;
        repeat ($urandom_range(1, 4)) segment(2, f + 1);
        void'(prog.jalr($urandom_range(1, 2), 0, func_link[f]));
      end
      leaf_entry = prog.cursor;
      void'(prog.jalr(1, 0, 1));

      // Recursion deeper than the return stack
      prog.org(REC_PC);
      void'(prog.plain(1));
      ret = prog.cond(2, '0, REC_DEPTH + 1, 64'd1 << REC_DEPTH);
      void'(prog.jal(2, 1, REC_PC));
      prog.insts[ret].target = prog.cursor;
      void'(prog.jalr(1, 0, 1));

      // Trap handler
      prog.org(VECTOR_PC);
      straight(2, 5);
      void'(prog.emit(2, K_MRET));

      tage_gadget();
      age_gadget();

      // Boot entry
      prog.org(ENTRY_PC);
      straight(2, 4);
      void'(prog.jal(2, 0, MAIN_PC));

      // Main loop with the directed gadgets spread through it
      prog.org(MAIN_PC);
      for (int seg = 0; seg < 70; seg++) begin
        case (seg)
          5: alias_pair(1, 0);
          12: alias_pair(2, 1);
          16: alias_pair(2, 2);
          20: begin
            void'(prog.jal(2, 1, leaf_entry));
            void'(prog.jal(2, 1, leaf_entry));
          end
          30: void'(prog.jal(2, 1, REC_PC));
          40: alias_pair(2, 0);
          default: segment(0, 0);
        endcase
      end
      void'(prog.jal(2, 0, MAIN_PC));
      prog.finalize();
    endfunction
  endclass

  // One instruction as the front end delivered it, with the outcome the front end assumed
  typedef struct {
    pc_t        pc;
    int         len;
    int         slot;
    kind_e      kind;
    slot_type_e stype;
    ras_op_e    actual_ras;
    bit         taken;
    pc_t        pred_next;
    ras_op_e    ras;
    longint     ready;
  } fe_inst_t;

  // One fetch block from fetch to retire
  class blk_rec;
    int                              seq;
    logic          [FTQ_ENTRY_W-1:0] entry;
    logic                            pos;
    pc_t                             start;
    longint                          fetched;
    bit                              need_write;
    bit                              aligned;
    ftq_pred_t                       pred;
    pc_t                             next_pc;
    hstate_t                         entry_state;
    fe_inst_t                        insts        [$];
    int                              executed;
    pred_block_t                     lookup;
    bit                              lookup_valid;
    align_actual_t                   sent;
    bit                              cut_valid;
    bit                              cut_exec;
    int                              cut_slot;
    bit                              cut_taken;

    function hstate_t after();
      hstate_t state;
      state = entry_state;
      foreach (insts[i]) begin
        hs_apply(state, insts[i].kind == K_COND, insts[i].taken, insts[i].pred_next, insts[i].ras,
                 insts[i].pc + pc_t'(2 * insts[i].len));
      end
      return state;
    endfunction
  endclass

  // Only the last instruction a block delivered can be its taken exit
  function automatic bit actual_exit_taken(blk_rec b);
    return b.insts.size() > 0 && b.insts[b.insts.size()-1].taken;
  endfunction

  // History update of the block as executed: a count of its conditionals that fell through, and
  // whether it left through a taken transfer
  function automatic hist_upd_t actual_upd(blk_rec b);
    hist_upd_t upd;
    upd = '0;
    foreach (b.insts[i]) if (b.insts[i].kind == K_COND && !b.insts[i].taken) upd.nt_count++;
    upd.taken = actual_exit_taken(b);
    return upd;
  endfunction

  function automatic bit is_direct_long(slot_type_e t);
    return t inside {SLOT_CALL, SLOT_JUMP, SLOT_COND_LONG};
  endfunction

  function automatic bit is_indirect(slot_type_e t);
    return t inside {SLOT_ICALL, SLOT_IJUMP};
  endfunction

  // Table updates one retired block must, may or must not issue, from its actual outcome and
  // the prediction its lookup wrote into the FTQ. Each table is judged on its own: it may be
  // written only when the outcome differs from what the lookup read from it. This is a struct
  // rather than a class because a new object draws a seed from the stepping thread and would
  // change the stimulus of every later cycle.
  typedef struct {
    blk_rec           blk;
    pc_t              start;
    longint           retired;
    bit               need_dir;
    bit               need_btb;
    bit               need_ind;
    bit               allow_dir;
    bit               allow_btb;
    bit               allow_ind;
    bit               ind_long;
    bit               weak_counter;
    bit               got_dir;
    bit               got_btb;
    bit               got_ind;
    // Passed over by the writes of each table (direction, target array, indirect)
    bit               done[3];
    logic [SLOTS-1:0] cond;
    logic [SLOTS-1:0] taken;
    logic [SLOTS-1:0] exec_mask;
    bit               exit_valid;
    int               exit_slot;
    slot_type_e       exit_type;
    pc_t              exit_target;
    pc_t              ind_predicted;
  } upd_expect_t;

  function automatic upd_expect_t upd_expect_new(blk_rec b, longint now);
    upd_expect_t e;
    bit          types_differ;
    bit          types_differ_exec;
    bit          dir_miss;
    bit          dir_change;
    bit          exit_predicted;
    bit          exit_unpredicted;
    bit          target_wrong;
    bit          ind_fallback;
    fe_inst_t    last;
    e.blk           = b;
    e.start         = b.start;
    e.retired       = now;
    e.cond          = '0;
    e.taken         = '0;
    e.exec_mask     = '0;
    e.exit_valid    = 1'b0;
    e.exit_slot     = 0;
    e.exit_type     = SLOT_NONE;
    e.exit_target   = '0;
    e.ind_predicted = '0;
    e.got_dir       = 1'b0;
    e.got_btb       = 1'b0;
    e.got_ind       = 1'b0;
    e.done          = '{1'b0, 1'b0, 1'b0};

    // Executed slots and conditional outcomes
    foreach (b.insts[i]) begin
      for (int s = b.insts[i].slot - b.insts[i].len + 1; s <= b.insts[i].slot; s++)
      if (s >= 0) e.exec_mask[s] = 1'b1;
      if (b.insts[i].kind == K_COND) begin
        e.cond[b.insts[i].slot]  = 1'b1;
        e.taken[b.insts[i].slot] = b.insts[i].taken;
      end
    end

    // Actual exit: only the last instruction can be a taken transfer
    exit_predicted = 1'b0;
    if (b.insts.size() > 0) begin
      last = b.insts[b.insts.size()-1];
      if (last.taken) begin
        e.exit_valid    = 1'b1;
        e.exit_slot     = last.slot;
        e.exit_type     = last.stype;
        e.exit_target   = last.pred_next;
        exit_predicted  = b.lookup.exit_valid && int'(b.lookup.exit_slot) == last.slot;
        e.ind_predicted = exit_predicted ? b.lookup.next : '0;
      end
    end

    // Direction: issued exactly when some executed conditional changes a table by what the
    // lookup saw
    dir_miss = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (e.cond[s] && e.taken[s] != b.lookup.dir.taken[s]) dir_miss = 1'b1;
    end
    dir_change        = lk_pred_model::dir_update_due(e.cond, e.taken, b.lookup.dir);
    e.weak_counter    = dir_change && !dir_miss;

    // Target array: types that differ from the lookup's in an executed slot, or a direct exit
    // predicted at the right slot with the wrong target, must be written. Types that differ
    // only in slots align found past the executed part, or an exit whose stored target the
    // lookup did not show, may be.
    types_differ      = 1'b0;
    types_differ_exec = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (b.sent.known[s] && b.lookup.types[s] != b.sent.types[s]) types_differ = 1'b1;
      if (e.exec_mask[s] && b.lookup.types[s] != b.sent.types[s]) types_differ_exec = 1'b1;
    end
    target_wrong = e.exit_valid && exit_predicted && e.exit_target != b.lookup.next &&
        (is_direct_long(e.exit_type) || is_cond(e.exit_type));

    // A wrong indirect target writes the indirect table, and also the target array when the
    // lookup predicted this exit, missed the indirect table and fell back on a zero long target.
    // Every target-array write of a block with an indirect exit carries the actual target.
    // An indirect exit the lookup did not predict has no predicted target, so it writes the
    // indirect table even when it jumped to its own fall-through.
    e.allow_ind = e.exit_valid && is_indirect(e.exit_type) &&
        (!exit_predicted || e.exit_target != e.ind_predicted);
    ind_fallback = e.allow_ind && exit_predicted && !b.lookup.ind_hit && b.lookup.next == '0;
    e.ind_long = e.exit_valid && is_indirect(e.exit_type);
    e.need_ind = b.lookup_valid && e.allow_ind;
    e.need_dir = b.lookup_valid && dir_change;
    e.allow_dir = !b.lookup_valid || dir_change;
    e.need_btb = b.lookup_valid && (types_differ_exec || target_wrong || ind_fallback);
    exit_unpredicted = e.exit_valid && !exit_predicted;
    e.allow_btb = !b.lookup_valid || types_differ || target_wrong || ind_fallback ||
        (exit_unpredicted && (is_direct_long(e.exit_type) || is_cond(e.exit_type)));
    return e;
  endfunction

  // Writes that a pair of blocks A, B retiring one after the other makes for A: the second-block
  // target and the select replacement
  typedef struct {
    longint               retired;
    bit                   required;
    pc_t                  start;
    logic [BTB_WAY_W-1:0] way;
    pc_t                  target;
  } second_expect_t;

  typedef struct {
    longint     retired;
    bit         required;
    sel_write_t wr;
  } sel_expect_t;

  // B was cut at its alternate slot by a redirect, the instruction there executed with the
  // alternate direction, and that slot's counter flips with it
  function automatic bit alt_happened(blk_rec b);
    alt_t      alt;
    dir_pred_t dir;
    int        c;
    if (!b.lookup_valid || !b.lookup.alt.valid || !b.cut_valid || !b.cut_exec) return 1'b0;
    alt = b.lookup.alt;
    dir = b.lookup.dir;
    c   = int'(alt.slot);
    if (b.cut_slot != c || b.cut_taken != alt.taken) return 1'b0;
    if (dir.provider[c] == '0) return dir.prov_ctr[c] == (alt.taken ? 3'd1 : 3'd2);
    return dir.prov_ctr[c] == (alt.taken ? 3'd3 : 3'd4);
  endfunction

  function automatic bit upd_quiet(upd_expect_t e);
    return !e.allow_dir && !e.allow_btb && !e.allow_ind;
  endfunction

  function automatic bit upd_accepts(upd_expect_t e, bit dir_valid, bit btb_valid, bit ind_valid);
    if (dir_valid && (e.got_dir || e.done[0] || !e.allow_dir)) return 1'b0;
    if (btb_valid && (e.got_btb || e.done[1] || !e.allow_btb)) return 1'b0;
    if (ind_valid && (e.got_ind || e.done[2] || !e.allow_ind)) return 1'b0;
    return 1'b1;
  endfunction

  // Fields of one update cycle that differ from this block's outcome
  function automatic string upd_differences(upd_expect_t e, dir_update_t dir, btb_update_t btb,
                                            ind_update_t ind);
    string diff;
    diff = "";
    if (dir.valid) begin
      if (dir.start != e.start) diff = {diff, " dir.start"};
      if (dir.cond != e.cond) diff = {diff, " dir.cond"};
      if ((dir.taken & e.cond) != (e.taken & e.cond)) diff = {diff, " dir.taken"};
      if (e.blk.lookup_valid && dir.snap != e.blk.lookup.snap) diff = {diff, " dir.snap"};
      if (e.blk.lookup_valid && dir.pred_taken != e.blk.lookup.dir.taken)
        diff = {diff, " dir.pred_taken"};
    end
    if (btb.valid) begin
      if (btb.start != e.start) diff = {diff, " btb.start"};
      if (btb.hit != e.blk.lookup.btb_hit) diff = {diff, " btb.hit"};
      if (btb.hit && btb.way != e.blk.lookup.btb_way) diff = {diff, " btb.way"};
      if ((btb.known & ~e.blk.sent.known) != '0) diff = {diff, " btb.known_beyond_block"};
      if ((e.exec_mask & ~btb.known) != '0) diff = {diff, " btb.known_missing"};
      for (int s = 0; s < SLOTS; s++) begin
        if (btb.known[s] && btb.types[s] != e.blk.sent.types[s])
          diff = {diff, $sformatf(" btb.types[%0d]", s)};
        if (btb.known[s] && btb.offsets[s] != e.blk.sent.offsets[s])
          diff = {diff, $sformatf(" btb.offsets[%0d]", s)};
      end
      if ((e.exit_valid && is_direct_long(e.exit_type)) || e.ind_long) begin
        if (!btb.long_valid || int'(btb.long_slot) != e.exit_slot || btb.long_target != e.exit_target)
          diff = {diff, " btb.long"};
      end else if (btb.long_valid) begin
        if (!(e.blk.sent.long_valid && btb.long_slot == e.blk.sent.long_slot &&
              btb.long_target == e.blk.sent.long_target))
          diff = {diff, " btb.long_unneeded"};
      end
    end
    if (ind.valid) begin
      if (ind.start != e.start) diff = {diff, " ind.start"};
      if (ind.target != e.exit_target) diff = {diff, " ind.target"};
      if (ind.ipath != e.blk.lookup.snap.ipath) diff = {diff, " ind.ipath"};
    end
    return diff;
  endfunction

  function automatic string upd_show(upd_expect_t e);
    return $sformatf(
        "block %h entry %0d/%0d: need %0b%0b%0b allow %0b%0b%0b exit %0b/%0d %s %h cond %h taken %h exec %h known %h lookup hit %0b/%0d ind %0b exit %0b/%0d next %h",
        e.start,
        e.blk.entry,
        e.blk.pos,
        e.need_dir,
        e.need_btb,
        e.need_ind,
        e.allow_dir,
        e.allow_btb,
        e.allow_ind,
        e.exit_valid,
        e.exit_slot,
        e.exit_type.name(),
        e.exit_target,
        e.cond,
        e.taken,
        e.exec_mask,
        e.blk.sent.known,
        e.blk.lookup.btb_hit,
        e.blk.lookup.btb_way,
        e.blk.lookup.ind_hit,
        e.blk.lookup.exit_valid,
        e.blk.lookup.exit_slot,
        e.blk.lookup.next
    );
  endfunction

endpackage
