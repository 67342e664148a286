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
  localparam int NUM_FUNCS = 8;
  localparam int REC_DEPTH = 39;

  // Random program generator
  class tb_program_gen;
    tb_program prog;
    pc_t       func_entry  [NUM_FUNCS];
    int        func_link   [NUM_FUNCS];
    pc_t       leaf_entry;
    int        fixups      [        $];
    int        alias_count;

    function new(tb_program image);
      prog = image;
      alias_count = 0;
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
    int                          seq;
    logic      [FTQ_ENTRY_W-1:0] entry;
    pc_t                         start;
    longint                      fetched;
    bit                          need_write;
    bit                          aligned;
    ftq_pred_t                   pred;
    pc_t                         next_pc;
    hstate_t                     entry_state;
    fe_inst_t                    insts       [$];
    int                          executed;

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

endpackage
