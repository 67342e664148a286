// Reference model of lk_align: predecode, block walk and expected outputs

package tb_lk_align_pkg;
  import lk_pkg::*;

  localparam int MAX_INSTS = SLOTS + 1;

  // Half of a 32-bit instruction carried from the last slot of one block into the next
  typedef struct packed {
    logic        valid;
    logic [15:0] half;
    fault_e      fault;
    pc_t         pc;
  } carry_t;

  // Predecoded instruction
  typedef struct {
    bit         control;
    bit         direct;
    bit         cond;
    bit         fence_i;
    slot_type_e kind;
    pc_t        target;
  } pre_t;

  // Every instruction of one block in address order
  typedef struct {
    int          count;
    int          first[MAX_INSTS];
    int          last[MAX_INSTS];
    pc_t         pc[MAX_INSTS];
    bit          rvc[MAX_INSTS];
    logic [31:0] raw[MAX_INSTS];
    fault_e      low_fault[MAX_INSTS];
    fault_e      high_fault[MAX_INSTS];
    pre_t        pre[MAX_INSTS];
    bit          carried_in;
    bit          carries_out;
    carry_t      carry_out;
  } scan_t;

  // Expected instruction on o_inst
  typedef struct {
    inst_t inst;
    bit    slot_either;
    slot_t slot_other;
    bit    check_raw;
    bit    check_raw_low;
    bit    check_next;
    bit    fence_i;
    int    block_id;
  } exp_inst_t;

  // Expected o_actual of one block
  typedef struct {
    align_actual_t actual;
    logic [SLOTS-1:0] check_offset;
    int long_mode;  // 0 none, 1 exact, 2 free (near conditional exit)
    int block_id;
  } exp_actual_t;

  // Expected o_redirect
  typedef struct {
    int_redirect_t redirect;
    bit            slot_either;
    slot_t         slot_other;
    bit            check_taken_ras;
    bit            refetch_either;
    pc_t           refetch_target;
    string         kind;
    int            block_id;
  } exp_redirect_t;

  // Outcome of one block
  typedef struct {
    exp_inst_t     insts[MAX_INSTS];
    int            inst_count;
    exp_actual_t   actual;
    bit            redirect_valid;
    exp_redirect_t redirect;
    bit            fault_hit;
    bit            fault_upper;
    bit            fence_hit;
    bit            ambiguous;
    carry_t        carry_out;
    bit            cond_class_only;
    bit            indirect_before_exit;
    bit            straddle_in;
    bit            fallthrough_cut_carry;
  } block_result_t;

  function automatic int block_slots(pc_t start);
    if (start[11:5] != 7'h7f) return SLOTS;
    return SLOTS - int'(start[4:1]);
  endfunction

  function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic logic [4:0] fault_cause(fault_e f);
    return (f == FAULT_PAGE) ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS;
  endfunction

  // Class of a conditional from its target line and the line of the slot holding its last half
  function automatic slot_type_e cond_class(pc_t target, pc_t slot_addr);
    line_t delta;
    delta = target[PC_W-1:LINE_OFF_W] - slot_addr[PC_W-1:LINE_OFF_W];
    case (delta)
      '1: return SLOT_COND_PREV;
      line_t'(0): return SLOT_COND_SAME;
      line_t'(1): return SLOT_COND_NEXT;
      line_t'(2): return SLOT_COND_NEXT2;
      default: return SLOT_COND_LONG;
    endcase
  endfunction

  function automatic slot_type_e jalr_kind(logic [4:0] rd, logic [4:0] rs1);
    if (is_link(rd) && (!is_link(rs1) || rs1 == rd)) return SLOT_ICALL;
    if (!is_link(rd) && is_link(rs1)) return SLOT_RET;
    if (is_link(rd) && is_link(rs1)) return SLOT_CORET;
    return SLOT_IJUMP;
  endfunction

  // Immediates
  function automatic pc_t imm_b(logic [31:0] w);
    return pc_t'(signed'({w[31], w[7], w[30:25], w[11:8], 1'b0}));
  endfunction

  function automatic pc_t imm_j(logic [31:0] w);
    return pc_t'(signed'({w[31], w[19:12], w[20], w[30:21], 1'b0}));
  endfunction

  function automatic pc_t imm_cj(logic [15:0] h);
    return pc_t'(signed'({h[12], h[8], h[10:9], h[6], h[7], h[2], h[11], h[5:3], 1'b0}));
  endfunction

  function automatic pc_t imm_cb(logic [15:0] h);
    return pc_t'(signed'({h[12], h[6:5], h[2], h[11:10], h[4:3], 1'b0}));
  endfunction

  // Encoders for the memory image
  function automatic logic [31:0] enc_branch(int offset, logic [2:0] funct3, logic [4:0] rs1,
                                             logic [4:0] rs2);
    logic [12:0] imm;
    imm = offset[12:0];
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_jal(int offset, logic [4:0] rd);
    logic [20:0] imm;
    imm = offset[20:0];
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_jalr(logic [4:0] rd, logic [4:0] rs1, logic [11:0] imm);
    return {imm, rs1, 3'b000, rd, 7'b1100111};
  endfunction

  function automatic logic [15:0] enc_cj(int offset);
    logic [11:0] imm;
    imm = offset[11:0];
    return {3'b101, imm[11], imm[4], imm[9:8], imm[10], imm[6], imm[7], imm[3:1], imm[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cb(int offset, bit bnez, logic [2:0] rs1);
    logic [8:0] imm;
    imm = offset[8:0];
    return {2'b11, bnez, imm[8], imm[4:3], rs1, imm[7:6], imm[2:1], imm[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cjr(bit jalr, logic [4:0] rs1);
    return {3'b100, jalr, rs1, 5'd0, 2'b10};
  endfunction

  // Predecode from the encoding alone
  function automatic pre_t predecode(logic [31:0] raw, bit rvc, pc_t pc, pc_t slot_addr);
    pre_t p;
    p.control = 0;
    p.direct = 0;
    p.cond = 0;
    p.fence_i = !rvc && raw[6:0] == 7'b0001111 && raw[14:12] == 3'b001;
    p.kind = SLOT_NONE;
    p.target = '0;
    if (rvc) begin
      logic [15:0] h;
      h = raw[15:0];
      if (h[1:0] == 2'b01 && h[15:13] == 3'b101) begin
        p.control = 1;
        p.direct = 1;
        p.kind = SLOT_JUMP;
        p.target = pc + imm_cj(h);
      end else if (h[1:0] == 2'b01 && h[15:14] == 2'b11) begin
        p.control = 1;
        p.cond = 1;
        p.target = pc + imm_cb(h);
        p.kind = cond_class(p.target, slot_addr);
      end else if (h[1:0] == 2'b10 && h[15:13] == 3'b100 && h[6:2] == 5'd0 && h[11:7] != 5'd0) begin
        p.control = 1;
        p.kind = h[12] ? jalr_kind(5'd1, h[11:7]) : jalr_kind(5'd0, h[11:7]);
      end
    end else begin
      case (raw[6:0])
        7'b1101111: begin
          p.control = 1;
          p.direct = 1;
          p.kind = is_link(raw[11:7]) ? SLOT_CALL : SLOT_JUMP;
          p.target = pc + imm_j(raw);
        end
        7'b1100111:
        if (raw[14:12] == 3'b000) begin
          p.control = 1;
          p.kind = jalr_kind(raw[11:7], raw[19:15]);
        end
        7'b1100011:
        if (raw[14:13] != 2'b01) begin
          p.control = 1;
          p.cond = 1;
          p.target = pc + imm_b(raw);
          p.kind = cond_class(p.target, slot_addr);
        end
        default: ;
      endcase
    end
    return p;
  endfunction

  // Split a block into instructions from its first boundary
  function automatic void scan_block(input fetch_block_t b, input carry_t carry, output scan_t s);
    int n;
    int pos;
    n = block_slots(b.start);
    s.count = 0;
    s.carried_in = carry.valid;
    s.carries_out = 0;
    s.carry_out = '0;
    pos = 0;
    if (carry.valid) begin
      s.first[0] = -1;
      s.last[0] = 0;
      s.pc[0] = carry.pc;
      s.rvc[0] = 0;
      s.raw[0] = {b.half[0], carry.half};
      s.low_fault[0] = carry.fault;
      s.high_fault[0] = b.fault[0];
      s.pre[0] = predecode(s.raw[0], 0, carry.pc, b.start);
      s.count = 1;
      pos = 1;
    end
    while (pos < n) begin
      int i;
      i = s.count;
      s.first[i] = pos;
      s.pc[i] = b.start + pc_t'(2 * pos);
      s.low_fault[i] = b.fault[pos];
      if (b.half[pos][1:0] != 2'b11) begin
        s.last[i] = pos;
        s.rvc[i] = 1;
        s.raw[i] = {16'd0, b.half[pos]};
        s.high_fault[i] = FAULT_NONE;
      end else if (pos == n - 1) begin
        // Upper half lies in the next block
        s.last[i] = pos;
        s.rvc[i] = 0;
        s.raw[i] = {16'd0, b.half[pos]};
        s.high_fault[i] = FAULT_NONE;
        s.pre[i] = '{control: 0, direct: 0, cond: 0, fence_i: 0, kind: SLOT_NONE, target: '0};
        s.carries_out = 1;
        s.carry_out = '{valid: 1'b1, half: b.half[pos], fault: b.fault[pos], pc: s.pc[i]};
        s.count++;
        break;
      end else begin
        s.last[i] = pos + 1;
        s.rvc[i] = 0;
        s.raw[i] = {b.half[pos+1], b.half[pos]};
        s.high_fault[i] = b.fault[pos+1];
      end
      s.pre[i] = predecode(s.raw[i], s.rvc[i], s.pc[i], b.start + pc_t'(2 * s.last[i]));
      s.count++;
      pos = s.last[i] + 1;
    end
  endfunction

  function automatic exp_inst_t make_inst(scan_t s, int i, ftq_idx_t ftq, int block_id);
    exp_inst_t e;
    e.inst = '0;
    e.inst.pc = s.pc[i];
    e.inst.rvc = s.rvc[i];
    e.inst.raw = s.raw[i];
    e.inst.ftq = ftq;
    e.inst.slot = slot_t'(s.last[i]);
    e.inst.is_exit = 1'b0;
    e.inst.pred_next = s.pc[i] + (s.rvc[i] ? 40'd2 : 40'd4);
    e.slot_either = 0;
    e.slot_other = e.inst.slot;
    e.check_raw = 1;
    e.check_raw_low = 0;
    e.check_next = 1;
    e.fence_i = 0;
    e.block_id = block_id;
    return e;
  endfunction

  // Mark slots first..last as known with the actual types of the instructions covering them
  function automatic void set_known(inout exp_actual_t a, input scan_t s, input int upto,
                                    input int limit_inst);
    for (int slot = 0; slot <= upto && slot < SLOTS; slot++) begin
      a.actual.known[slot] = 1'b1;
      a.actual.types[slot] = SLOT_NONE;
    end
    for (int i = 0; i < limit_inst && i < s.count; i++) begin
      if (s.last[i] > upto) break;
      if (s.carries_out && i == s.count - 1) break;
      a.actual.types[s.last[i]] = s.pre[i].kind;
      if (s.pre[i].cond && s.pre[i].kind != SLOT_COND_LONG) begin
        a.check_offset[s.last[i]]   = 1'b1;
        a.actual.offsets[s.last[i]] = s.pre[i].target[5:1];
      end
    end
  endfunction

  // Expected handling of one block that align does not drop
  function automatic void walk_block(input fetch_block_t b, input ftq_pred_t p, input carry_t carry,
                                     input int block_id, output block_result_t w);
    scan_t s;
    int n;
    int e;
    int cut_inst;
    logic [SLOTS-1:0] pred_cond;
    logic [SLOTS-1:0] act_cond;
    logic [SLOTS-1:0] limit_mask;

    scan_block(b, carry, s);
    n = block_slots(b.start);
    e = p.exit_valid ? int'(p.exit_slot) : -1;

    w.inst_count = 0;
    w.redirect_valid = 0;
    w.fault_hit = 0;
    w.fault_upper = 0;
    w.fence_hit = 0;
    w.ambiguous = 0;
    w.carry_out = '0;
    w.cond_class_only = 0;
    w.indirect_before_exit = 0;
    w.straddle_in = carry.valid;
    w.fallthrough_cut_carry = 0;
    w.actual.actual = '0;
    w.actual.actual.valid = 1'b1;
    w.actual.actual.ftq = b.ftq;
    w.actual.check_offset = '0;
    w.actual.long_mode = 0;
    w.actual.block_id = block_id;
    w.redirect.redirect = '0;
    w.redirect.slot_either = 0;
    w.redirect.slot_other = '0;
    w.redirect.check_taken_ras = 1;
    w.redirect.refetch_either = 0;
    w.redirect.refetch_target = '0;
    w.redirect.kind = "";
    w.redirect.block_id = block_id;

    for (int slot = 0; slot < SLOTS; slot++) begin
      pred_cond[slot] = is_cond(p.types[slot]);
    end
    act_cond = '0;
    cut_inst = -1;

    for (int i = 0; i < s.count; i++) begin
      int lo;
      bit exit_here;
      bit straddle_out;
      lo = (s.first[i] < 0) ? 0 : s.first[i];
      straddle_out = s.carries_out && i == s.count - 1;
      exit_here = e >= lo && e <= s.last[i];

      // Fault reached: deliver it, know nothing from it on
      if (s.low_fault[i] != FAULT_NONE || (!s.rvc[i] && !straddle_out &&
                                           s.high_fault[i] != FAULT_NONE)) begin
        if (straddle_out) begin
          // First half faulted at the last slot: the fault travels with the carry
          w.ambiguous = 1;
          w.carry_out = s.carry_out;
          break;
        end
        w.insts[w.inst_count] = make_inst(s, i, b.ftq, block_id);
        w.insts[w.inst_count].inst.exc.valid = 1'b1;
        if (s.low_fault[i] != FAULT_NONE) begin
          w.insts[w.inst_count].inst.exc.cause = fault_cause(s.low_fault[i]);
          w.insts[w.inst_count].check_raw = 0;
          w.insts[w.inst_count].check_next = 0;
          if (!s.rvc[i] && s.first[i] >= 0) begin
            w.insts[w.inst_count].slot_either = 1;
            w.insts[w.inst_count].slot_other  = slot_t'(s.first[i]);
          end
        end else begin
          w.insts[w.inst_count].inst.exc.cause = fault_cause(s.high_fault[i]);
          w.insts[w.inst_count].inst.exc.upper = 1'b1;
          w.insts[w.inst_count].check_raw = 0;
          w.insts[w.inst_count].check_raw_low = 1;
          w.fault_upper = 1;
        end
        w.inst_count++;
        if (exit_here) w.ambiguous = 1;
        w.fault_hit = 1;
        if (lo > 0) set_known(w.actual, s, lo - 1, i);
        return;
      end

      // A fence.i that ends at or before the exit ends the block with no redirect, and align
      // takes nothing more until a redirect. One whose first half is the predicted exit is a
      // false exit, and one whose first half is the last slot is cut in the next block.
      if (s.pre[i].fence_i && !straddle_out && (e < 0 || s.last[i] <= e)) begin
        w.insts[w.inst_count] = make_inst(s, i, b.ftq, block_id);
        w.insts[w.inst_count].fence_i = 1;
        w.inst_count++;
        set_known(w.actual, s, s.last[i], i + 1);
        w.fence_hit = 1;
        return;
      end

      if (exit_here) begin
        if (e != s.last[i] || !s.pre[i].control || straddle_out) begin
          // False exit: refetch at the instruction that holds the slot
          set_known(w.actual, s, s.last[i], i + 1);
          w.redirect_valid = 1;
          w.redirect.redirect.valid = 1'b1;
          w.redirect.redirect.ftq = b.ftq;
          w.redirect.redirect.slot = slot_t'(e);
          w.redirect.redirect.refetch = 1'b1;
          w.redirect.redirect.clear_slots = s.rvc[i] ? 2'd1 : 2'd2;
          w.redirect.redirect.target = s.pc[i];
          w.redirect.check_taken_ras = 0;
          if (e != s.last[i]) begin
            w.redirect.slot_either = 1;
            w.redirect.slot_other  = slot_t'(s.last[i]);
          end
          if (s.first[i] < 0) w.redirect.kind = "false_exit_stitched";
          else if (straddle_out) w.redirect.kind = "false_exit_last_half";
          else if (e != s.last[i]) w.redirect.kind = "false_exit_first_half";
          else w.redirect.kind = "false_exit";
          return;
        end

        // Real exit
        w.insts[w.inst_count] = make_inst(s, i, b.ftq, block_id);
        w.insts[w.inst_count].inst.is_exit = 1'b1;
        w.insts[w.inst_count].inst.pred_next = p.next;
        w.inst_count++;
        set_known(w.actual, s, s.last[i], i + 1);
        if (s.pre[i].kind inside {SLOT_JUMP, SLOT_CALL, SLOT_COND_LONG}) begin
          w.actual.long_mode = 1;
          w.actual.actual.long_valid = 1'b1;
          w.actual.actual.long_target = s.pre[i].target;
          w.actual.actual.long_slot = slot_t'(s.last[i]);
        end else if (s.pre[i].cond) begin
          w.actual.long_mode = 2;
          w.actual.actual.long_target = s.pre[i].target;
          w.actual.actual.long_slot = slot_t'(s.last[i]);
        end
        cut_inst = i;
        break;
      end

      // Unpredicted direct jump before the exit
      if (s.pre[i].direct) begin
        w.insts[w.inst_count] = make_inst(s, i, b.ftq, block_id);
        w.insts[w.inst_count].inst.is_exit = 1'b1;
        w.insts[w.inst_count].inst.pred_next = s.pre[i].target;
        w.inst_count++;
        set_known(w.actual, s, s.last[i], i + 1);
        w.actual.long_mode = 1;
        w.actual.actual.long_valid = 1'b1;
        w.actual.actual.long_target = s.pre[i].target;
        w.actual.actual.long_slot = slot_t'(s.last[i]);
        w.redirect_valid = 1;
        w.redirect.redirect.valid = 1'b1;
        w.redirect.redirect.ftq = b.ftq;
        w.redirect.redirect.slot = slot_t'(s.last[i]);
        w.redirect.redirect.taken = 1'b1;
        w.redirect.redirect.ras_op = slot_ras_op(s.pre[i].kind);
        w.redirect.redirect.target = s.pre[i].target;
        w.redirect.kind = (s.pre[i].kind == SLOT_CALL) ? "unpredicted_call" : "unpredicted_jump";
        return;
      end

      if (straddle_out) begin
        w.carry_out = s.carry_out;
        break;
      end
      if (s.pre[i].control && !s.pre[i].cond) w.indirect_before_exit = 1;
      if (s.pre[i].cond) act_cond[s.last[i]] = 1'b1;
      w.insts[w.inst_count] = make_inst(s, i, b.ftq, block_id);
      w.inst_count++;
    end

    // Conditionals before the exit, or before the end when falling through
    limit_mask = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (cut_inst >= 0) limit_mask[slot] = slot < e;
      else limit_mask[slot] = slot < n;
    end
    if (cut_inst < 0) set_known(w.actual, s, n - 1, s.count);

    if ((pred_cond & limit_mask) != (act_cond & limit_mask)) begin
      w.redirect_valid = 1;
      w.redirect.redirect.valid = 1'b1;
      w.redirect.redirect.ftq = b.ftq;
      w.redirect.redirect.target = p.next;
      if (cut_inst >= 0) begin
        w.redirect.redirect.slot   = slot_t'(e);
        w.redirect.redirect.taken  = 1'b1;
        w.redirect.redirect.ras_op = slot_ras_op(s.pre[cut_inst].kind);
      end else begin
        w.redirect.redirect.slot = slot_t'(n - 1);
        w.redirect.redirect.taken = 1'b0;
        w.redirect.redirect.ras_op = RAS_NONE;
        // The last slot starts an instruction that ends in the next block. Cutting with the
        // fall-through target needs that half kept across the redirect, and a refetch of the
        // instruction is accepted as well
        w.fallthrough_cut_carry = w.carry_out.valid;
        w.redirect.refetch_either = w.carry_out.valid;
        w.redirect.refetch_target = w.carry_out.pc;
      end
      if ((pred_cond & limit_mask & ~act_cond) != '0) w.redirect.kind = "cond_false_slot";
      else w.redirect.kind = "cond_missed";
    end else if (cut_inst >= 0 && slot_ras_op(s.pre[cut_inst].kind) != p.ras_op) begin
      w.redirect_valid = 1;
      w.redirect.redirect.valid = 1'b1;
      w.redirect.redirect.ftq = b.ftq;
      w.redirect.redirect.target = p.next;
      w.redirect.redirect.slot = slot_t'(e);
      w.redirect.redirect.taken = 1'b1;
      w.redirect.redirect.ras_op = slot_ras_op(s.pre[cut_inst].kind);
      w.redirect.kind = "stack_action";
    end

    // Same conditional slots but a different class somewhere
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (limit_mask[slot] && pred_cond[slot] && act_cond[slot] &&
          p.types[slot] != w.actual.actual.types[slot])
        w.cond_class_only = 1;
    end
  endfunction

endpackage
