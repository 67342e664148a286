// lk_align testbench: random instruction image, fetched blocks and predictions against the model

module tb_lk_align;
  import lk_pkg::*;
  import tb_lk_align_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int REGION_BYTES_W = 17;
  localparam int REGION_HALVES = 1 << (REGION_BYTES_W - 1);
  localparam int PAGE_HALVES = 2048;
  localparam int FTQ_IDS = 2 * FTQ_ENTRIES;
  localparam int MAX_PRINTED_PER_KEY = 5;
  localparam int HANG_CYCLES = 1000;
  localparam int REDIRECT_LATE_CYCLES = 400;
  localparam int DRAIN_CYCLES = 3000;

  // Memory kinds
  typedef enum int {
    K_FILL16,
    K_FILL32,
    K_BRANCH,
    K_CBRANCH,
    K_JAL,
    K_CJ,
    K_JALR,
    K_CJR,
    K_ILLEGAL32,
    K_EBREAK
  } kind_e;

  logic clk;
  logic rst_n;
  redirect_t redirect;
  fetch_block_t [1:0] block;
  ftq_idx_t [1:0] next_ftq;
  logic block_ready;
  ftq_idx_t [1:0] ftq_rd_idx;
  ftq_pred_t [1:0] ftq_rd;
  align_actual_t [1:0] actual;
  int_redirect_t align_redirect;
  inst_t [DEC_WIDTH-1:0] inst;
  logic [DEC_WIDTH-1:0] inst_valid;
  logic inst_ready;

  lk_align u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_redirect   (redirect),
      .i_block      (block),
      .i_next_ftq   (next_ftq),
      .o_block_ready(block_ready),
      .o_ftq_rd_idx (ftq_rd_idx),
      .i_ftq_rd     (ftq_rd),
      .o_actual     (actual),
      .o_redirect   (align_redirect),
      .o_inst       (inst),
      .o_inst_valid (inst_valid),
      .i_inst_ready (inst_ready)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // Run settings
  int blocks_target;
  int trace_from;
  bit never_stall;
  int trace_to;
  int reset_every;
  int errors;
  int err_by_key[string];
  int cycle;
  bit finishing;

  // Memory image
  logic [15:0] mem[REGION_HALVES];
  bit is_start[REGION_HALVES];
  kind_e kind_at[REGION_HALVES];
  pc_t base;

  // Predictions as the FTQ holds them
  ftq_pred_t pred_store[FTQ_IDS];
  bit pred_written[FTQ_IDS];
  int pred_visible[FTQ_IDS];
  int ftq_tick;

  // Fetch side
  pc_t fetch_pc;
  int fetch_entry;
  carry_t gen_carry;
  int restart_wait;
  int clear_next;
  bit restart_next;
  bit after_reset_next;
  int blocks_sent;

  // Back-end side
  redirect_t be_redirect;
  bit be_active;
  int be_due;
  ftq_idx_t last_ftq_seen;
  int ready_mode;
  int ready_mode_until;
  int stall_until;

  // Model state
  bit dropping;
  carry_t model_carry;
  exp_inst_t exp_insts[$];
  exp_actual_t exp_actuals[$];
  exp_actual_t maybe_actuals[$];
  int maybe_until;
  bit red_pending;
  exp_redirect_t red_exp;
  int red_since;
  bit fault_pending;
  // After a fence.i: its back-end redirect is due once it is delivered. Align may take one more
  // block until it writes the fence.i block, and none from the cycle after that write.
  bit fence_pending;
  bit fence_wait;
  int fence_since;
  int fence_block;
  int fence_written;
  int fence_taken_before;
  int block_ids;
  int last_progress;
  int present_since;
  int reset_cycles_seen;
  bit releasing;
  int first_cycle_after_reset;
  bit restart_pending;
  pc_t restart_pc;
  int restart_entry;
  bit block_taken;

  // Coverage of the traffic
  int n_insts;
  int n_actuals;
  int n_long_checked;
  int n_offsets_checked;
  int n_blocks_walked;
  int n_blocks_dropped;
  int n_pairs;
  int n_late_preds;
  int n_stall_cycles;
  int n_be;
  int n_dec;
  int n_align_taken;
  int n_align_lost;
  int n_resets;
  int n_first_after_reset;
  int n_first_taken;
  int n_faults;
  int n_faults_upper;
  int n_fences;
  int n_fence_dropped;
  int n_straddle_block;
  int n_straddle_page;
  int n_ambiguous;
  int n_class_only;
  int n_indirect_before_exit;
  int n_fallthrough_cut_carry;
  int n_refetch_instead;
  int n_head_changed;
  bit head_held;
  inst_t head_inst;
  int n_exits;
  int n_redirect_kind[string];

  function automatic void fail(string key, string msg);
    errors++;
    if (err_by_key.exists(key)) err_by_key[key]++;
    else err_by_key[key] = 1;
    if (err_by_key[key] <= MAX_PRINTED_PER_KEY) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void bump(string kind);
    if (n_redirect_kind.exists(kind)) n_redirect_kind[kind]++;
    else n_redirect_kind[kind] = 1;
  endfunction

  function automatic int kind_count(string kind);
    return n_redirect_kind.exists(kind) ? n_redirect_kind[kind] : 0;
  endfunction

  function automatic int ftq_id(ftq_idx_t idx);
    return int'(idx.entry) * 2 + int'(idx.pos);
  endfunction

  // Memory image, aliased every REGION_BYTES
  function automatic int half_index(pc_t addr);
    pc_t offset;
    offset = addr - base;
    return int'(offset[REGION_BYTES_W-1:1]);
  endfunction

  function automatic logic [15:0] read_half(pc_t addr);
    return mem[half_index(addr)];
  endfunction

  function automatic int snap_start(int index);
    for (int step = 0; step < REGION_HALVES; step++) begin
      if (is_start[(index+step)%REGION_HALVES]) return (index + step) % REGION_HALVES;
    end
    return index;
  endfunction

  // An instruction start, a third of them in the last 40 bytes of a page
  function automatic pc_t random_start();
    int index;
    if ($urandom_range(99) < 33) begin
      index = $urandom_range(REGION_HALVES / PAGE_HALVES - 1) * PAGE_HALVES + PAGE_HALVES - 1 -
          $urandom_range(19);
    end else begin
      index = $urandom_range(REGION_HALVES - 1);
    end
    return base + pc_t'(2 * snap_start(index));
  endfunction

  // Target for a direct transfer at halfword index, with its slot address, within the range
  function automatic int pick_offset(int index, int slot_index, int range);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int want;
      int choice;
      int got;
      int offset;
      choice = $urandom_range(5);
      if (choice <= 3) begin
        int line;
        line = (slot_index * 2) / 64 + choice - 1;
        want = (line * 64 + 2 * $urandom_range(31)) / 2;
      end else begin
        want = index + $urandom_range(2 * (range / 2)) - range / 2;
      end
      if (want < 0 || want >= REGION_HALVES) continue;
      got = snap_start(want);
      if (got < want) continue;
      offset = 2 * (got - index);
      if (offset < -range || offset > range - 2) continue;
      return offset;
    end
    return 0;
  endfunction

  function automatic logic [4:0] pick_reg(logic [4:0] choices[4]);
    return choices[$urandom_range(3)];
  endfunction

  function automatic logic [15:0] filler16();
    logic [15:0] h;
    do begin
      h = 16'($urandom);
      if (h[1:0] == 2'b11) h[1:0] = 2'($urandom_range(2));
    end while ((h[1:0] == 2'b01 && h[15:13] inside {3'b101, 3'b110, 3'b111}) ||
               (h[1:0] == 2'b10 && h[15:13] == 3'b100 && h[6:2] == 5'd0));
    return h;
  endfunction

  function automatic logic [31:0] filler32();
    logic [31:0] w;
    do begin
      w = $urandom;
      w[1:0] = 2'b11;
    end while (w[6:0] inside {7'b1100011, 7'b1101111, 7'b1100111});
    return w;
  endfunction

  task automatic build_image();
    int index;
    logic [4:0] jal_rd[4] = '{5'd0, 5'd1, 5'd5, 5'd3};
    logic [4:0] jalr_rd[4] = '{5'd0, 5'd1, 5'd5, 5'd7};
    logic [4:0] jalr_rs1[4] = '{5'd1, 5'd5, 5'd6, 5'd10};
    case ($urandom_range(
        3
    ))
      0: base = 40'h00_8000_0000;
      1: base = 40'h7f_fffe_0000;
      2: base = 40'hff_fffe_0000;
      default: base = 40'h12_3456_0000;
    endcase

    // Layout
    index = 0;
    for (int i = 0; i < REGION_HALVES; i++) is_start[i] = 0;
    while (index < REGION_HALVES) begin
      int pick;
      kind_e kind;
      bit wide;
      pick = $urandom_range(99);
      if (pick < 38) kind = K_FILL16;
      else if (pick < 70) kind = K_FILL32;
      else if (pick < 78) kind = K_BRANCH;
      else if (pick < 83) kind = K_CBRANCH;
      else if (pick < 88) kind = K_JAL;
      else if (pick < 91) kind = K_CJ;
      else if (pick < 95) kind = K_JALR;
      else if (pick < 98) kind = K_CJR;
      else if (pick < 99) kind = K_ILLEGAL32;
      else kind = K_EBREAK;

      // 32-bit at the last halfword of most pages, never at the end of the image
      if (index % PAGE_HALVES == PAGE_HALVES - 1 && index != REGION_HALVES - 1 && $urandom_range(
              99
          ) < 85) begin
        kind_e wide_kinds[5] = '{K_FILL32, K_BRANCH, K_JAL, K_JALR, K_FILL32};
        kind = wide_kinds[$urandom_range(4)];
      end
      wide = kind inside {K_FILL32, K_BRANCH, K_JAL, K_JALR, K_ILLEGAL32};
      if (index == REGION_HALVES - 1 && wide) kind = K_FILL16;
      wide = kind inside {K_FILL32, K_BRANCH, K_JAL, K_JALR, K_ILLEGAL32};
      is_start[index] = 1;
      kind_at[index] = kind;
      index += wide ? 2 : 1;
    end

    // Encodings
    for (int i = 0; i < REGION_HALVES; i++) begin
      logic [31:0] word;
      bit wide;
      if (!is_start[i]) continue;
      wide = 0;
      case (kind_at[i])
        K_FILL16: word = {16'd0, filler16()};
        K_EBREAK: word = 32'h9002;
        K_FILL32: begin
          word = filler32();
          wide = 1;
        end
        K_ILLEGAL32: begin
          word = filler32();
          if ($urandom_range(1) != 0) begin
            word[6:0]   = 7'b1100111;
            word[14:12] = 3'($urandom_range(7, 1));
          end else begin
            word[6:0]   = 7'b1100011;
            word[14:12] = 3'($urandom_range(3, 2));
          end
          wide = 1;
        end
        K_BRANCH: begin
          logic [2:0] funct3s[6] = '{3'd0, 3'd1, 3'd4, 3'd5, 3'd6, 3'd7};
          word = enc_branch(pick_offset(i, i + 1, 4096), funct3s[$urandom_range(5)], 5'($urandom),
                            5'($urandom));
          wide = 1;
        end
        K_CBRANCH: word = {16'd0, enc_cb(pick_offset(i, i, 256), 1'($urandom), 3'($urandom))};
        K_JAL: begin
          word = enc_jal(pick_offset(i, i + 1, 65536), pick_reg(jal_rd));
          wide = 1;
        end
        K_CJ: word = {16'd0, enc_cj(pick_offset(i, i, 2048))};
        K_JALR: begin
          word = enc_jalr(pick_reg(jalr_rd), pick_reg(jalr_rs1), 12'($urandom));
          wide = 1;
        end
        K_CJR: word = {16'd0, enc_cjr(1'($urandom), pick_reg(jalr_rs1))};
        default: word = {16'd0, filler16()};
      endcase
      mem[i] = word[15:0];
      if (wide) mem[i+1] = word[31:16];
    end
  endtask

  // Fetched block as F2 hands it over
  function automatic fetch_block_t build_block(pc_t start, ftq_idx_t ftq);
    fetch_block_t b;
    int n;
    b = '0;
    b.valid = 1'b1;
    b.ftq = ftq;
    b.start = start;
    n = block_slots(start);
    for (int i = 0; i < SLOTS; i++) begin
      if (i < n) begin
        b.half[i] = read_half(start + pc_t'(2 * i));
        b.half_valid[i] = 1'b1;
      end else begin
        b.half[i] = 16'($urandom);
      end
      b.fault[i] = FAULT_NONE;
    end
    return b;
  endfunction

  function automatic slot_type_e random_control();
    slot_type_e kinds[11] = '{
        SLOT_CALL,
        SLOT_ICALL,
        SLOT_RET,
        SLOT_JUMP,
        SLOT_IJUMP,
        SLOT_COND_PREV,
        SLOT_COND_SAME,
        SLOT_COND_NEXT,
        SLOT_COND_NEXT2,
        SLOT_COND_LONG,
        SLOT_CORET
    };
    return kinds[$urandom_range(10)];
  endfunction

  function automatic slot_type_e random_cond();
    return slot_type_e'(int'(SLOT_COND_PREV) + $urandom_range(4));
  endfunction

  // A predicted type with a different stack action
  function automatic slot_type_e other_stack(slot_type_e kind);
    slot_type_e pick;
    do pick = random_control(); while (slot_ras_op(pick) == slot_ras_op(kind));
    if (kind == SLOT_JUMP && $urandom_range(1) != 0) pick = SLOT_CALL;
    if (kind == SLOT_CALL && $urandom_range(1) != 0) pick = SLOT_JUMP;
    return pick;
  endfunction

  function automatic pc_t exit_next(pre_t pre);
    if (pre.direct || pre.cond) begin
      if ($urandom_range(99) < 5) return random_start();
      return pre.target;
    end
    return random_start();
  endfunction

  // Prediction for a block, right or wrong in one of several ways
  function automatic ftq_pred_t make_pred(fetch_block_t b, carry_t carry, int clear);
    scan_t s;
    ftq_pred_t p;
    int n;
    int exit_inst;
    int plan;
    int limit;
    slot_type_e actual_kind[SLOTS];
    bit actual_control[SLOTS];

    scan_block(b, carry, s);
    n = block_slots(b.start);
    p = '0;
    p.valid = 1'b1;
    p.start = b.start;
    p.nslots = SLOT_CNT_W'(n);
    for (int slot = 0; slot < SLOTS; slot++) begin
      actual_kind[slot] = SLOT_NONE;
      actual_control[slot] = 0;
    end
    for (int i = 0; i < s.count; i++) begin
      if (s.carries_out && i == s.count - 1) break;
      actual_kind[s.last[i]] = s.pre[i].kind;
      actual_control[s.last[i]] = s.pre[i].control;
    end

    // Exact prediction
    exit_inst = -1;
    for (int i = 0; i < s.count; i++) begin
      if (s.carries_out && i == s.count - 1) break;
      if (!s.pre[i].control) continue;
      if (!s.pre[i].cond || $urandom_range(99) < 35) begin
        exit_inst = i;
        break;
      end
      p.types[s.last[i]] = s.pre[i].kind;
    end
    if (exit_inst >= 0) begin
      p.exit_valid = 1'b1;
      p.exit_slot = slot_t'(s.last[exit_inst]);
      p.types[s.last[exit_inst]] = s.pre[exit_inst].kind;
      p.next = exit_next(s.pre[exit_inst]);
      for (int slot = s.last[exit_inst] + 1; slot < n; slot++)
      if ($urandom_range(99) < 30) p.types[slot] = random_control();
    end

    // Wrong in one or two ways
    plan = $urandom_range(99);
    for (int round = 0; round < ((plan >= 93) ? 2 : 1); round++) begin
      int what;
      limit = p.exit_valid ? int'(p.exit_slot) : n;
      if (plan < 40) what = 0;
      else if (plan < 48) what = 1;
      else if (plan < 56) what = 2;
      else if (plan < 66) what = 3;
      else if (plan < 74) what = 5;
      else if (plan < 81) what = 6;
      else if (plan < 88) what = 7;
      else if (plan < 93) what = 8;
      else begin
        int mixes[6] = '{1, 2, 3, 5, 6, 7};
        what = mixes[$urandom_range(5)];
      end
      case (what)
        1: begin
          // Missed conditional
          for (int slot = 0; slot < limit; slot++)
          if (is_cond(p.types[slot]) && $urandom_range(1) != 0) begin
            p.types[slot] = SLOT_NONE;
            break;
          end
        end
        2: begin
          // False conditional slot
          if (limit > 0) begin
            int slot;
            slot = $urandom_range(limit - 1);
            if (!actual_control[slot]) p.types[slot] = random_cond();
          end
        end
        3, 4: begin
          // False exit, often on the first half of a 32-bit instruction
          int slot;
          bit found;
          found = 0;
          for (int attempt = 0; attempt < 6 && !found; attempt++) begin
            slot = $urandom_range(n - 1);
            if (actual_control[slot]) continue;
            if (attempt < 3 && $urandom_range(1) != 0) begin
              bit first_half;
              first_half = 0;
              for (int i = 0; i < s.count; i++) if (s.first[i] == slot && !s.rvc[i]) first_half = 1;
              if (!first_half) continue;
            end
            found = 1;
          end
          if (found) begin
            p.exit_valid = 1'b1;
            p.exit_slot = slot_t'(slot);
            p.types[slot] = random_control();
            p.next = random_start();
          end
        end
        5: begin
          // Direct jump left out, exit later or none
          for (int i = 0; i < s.count; i++) begin
            if (s.carries_out && i == s.count - 1) break;
            if (!s.pre[i].direct) continue;
            p.types[s.last[i]] = $urandom_range(2) == 0 ? random_cond() : SLOT_NONE;
            if (s.last[i] + 1 < n && $urandom_range(1) != 0) begin
              int slot;
              slot = $urandom_range(n - 1, s.last[i] + 1);
              p.exit_valid = 1'b1;
              p.exit_slot = slot_t'(slot);
              p.types[slot] = random_control();
              p.next = random_start();
            end else begin
              p.exit_valid = 1'b0;
            end
            break;
          end
        end
        6: begin
          // Exit with another stack action, such as a jump that became a call
          if (p.exit_valid && actual_control[p.exit_slot])
            p.types[p.exit_slot] = other_stack(actual_kind[p.exit_slot]);
        end
        7: begin
          // Other class for one conditional
          for (int slot = 0; slot < n; slot++)
          if (is_cond(p.types[slot]) && $urandom_range(1) != 0) begin
            slot_type_e pick;
            do pick = random_cond(); while (pick == p.types[slot]);
            p.types[slot] = pick;
            break;
          end
        end
        8: begin
          // Falls through
          p.exit_valid = 1'b0;
        end
        default: ;
      endcase
    end

    // First slots of a restart block are non-branch
    for (int slot = 0; slot < clear; slot++) begin
      p.types[slot] = SLOT_NONE;
      if (p.exit_valid && int'(p.exit_slot) == slot) p.exit_valid = 1'b0;
    end

    // Keep the prediction well formed
    limit = p.exit_valid ? int'(p.exit_slot) : n;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot >= n) p.types[slot] = SLOT_NONE;
      else if (slot < limit && is_uncond(p.types[slot])) p.types[slot] = SLOT_NONE;
    end
    if (p.exit_valid) begin
      if (p.types[p.exit_slot] == SLOT_NONE) p.types[p.exit_slot] = random_control();
      p.ras_op = slot_ras_op(p.types[p.exit_slot]);
    end else begin
      p.exit_slot = '0;
      p.ras_op = RAS_NONE;
      p.next = b.start + pc_t'(2 * n);
    end
    return p;
  endfunction

  // Prediction that reaches a fault cleanly: actual conditionals before it and nothing after
  function automatic ftq_pred_t fault_pred(fetch_block_t b, carry_t carry, int fault_inst,
                                           ftq_pred_t p);
    scan_t s;
    int n;
    scan_block(b, carry, s);
    n = block_slots(b.start);
    for (int slot = 0; slot < SLOTS; slot++) p.types[slot] = SLOT_NONE;
    for (int i = 0; i < fault_inst; i++) if (s.pre[i].cond) p.types[s.last[i]] = s.pre[i].kind;
    p.exit_valid = 1'b0;
    p.ras_op = RAS_NONE;
    p.exit_slot = '0;
    p.next = b.start + pc_t'(2 * n);
    if (s.last[fault_inst] + 1 < n && $urandom_range(1) != 0) begin
      int slot;
      slot = $urandom_range(n - 1, s.last[fault_inst] + 1);
      p.exit_valid = 1'b1;
      p.exit_slot = slot_t'(slot);
      p.types[slot] = random_control();
      p.ras_op = slot_ras_op(p.types[slot]);
      p.next = random_start();
    end
    return p;
  endfunction

  // Fetch faults: a whole page, or the slots of one line
  function automatic void add_faults(inout fetch_block_t b, inout ftq_pred_t p,
                                     input carry_t carry);
    int n;
    int line_break;
    int pick;
    block_result_t w;
    scan_t s;
    n = block_slots(b.start);
    pick = $urandom_range(999);
    if (carry.valid && b.start[11:0] == 12'd0 && pick < 250) begin
      for (int i = 0; i < n; i++) b.fault[i] = FAULT_PAGE;
    end else if (pick < 15) begin
      for (int i = 0; i < n; i++) b.fault[i] = FAULT_PAGE;
    end else if (pick < 40) begin
      line_break = (64 - int'(b.start[5:0])) / 2;
      if (line_break < n && $urandom_range(3) != 0) begin
        for (int i = line_break; i < n; i++) b.fault[i] = FAULT_ACCESS;
      end else begin
        for (int i = 0; i < n && i < line_break; i++) b.fault[i] = FAULT_ACCESS;
      end
    end else begin
      return;
    end

    walk_block(b, p, carry, 0, w);
    if (w.fault_hit || w.ambiguous) begin
      scan_block(b, carry, s);
      for (int i = 0; i < s.count; i++) begin
        if (s.low_fault[i] != FAULT_NONE || s.high_fault[i] != FAULT_NONE) begin
          p = fault_pred(b, carry, i, p);
          break;
        end
      end
      walk_block(b, p, carry, 0, w);
    end
    if (w.ambiguous) begin
      for (int i = 0; i < SLOTS; i++) b.fault[i] = FAULT_NONE;
    end
  endfunction

  // Present the next block or pair and write its prediction
  task automatic present_blocks();
    int count;
    count = ($urandom_range(99) < 30) ? 2 : 1;
    block = '0;
    for (int k = 0; k < count; k++) begin
      ftq_idx_t idx;
      fetch_block_t b;
      ftq_pred_t p;
      block_result_t w;
      int late;
      idx.entry = FTQ_ENTRY_W'(fetch_entry);
      idx.pos = 1'(k);
      b = build_block(fetch_pc, idx);
      p = make_pred(b, gen_carry, (k == 0) ? clear_next : 0);
      add_faults(b, p, gen_carry);
      walk_block(b, p, gen_carry, 0, w);
      gen_carry = w.carry_out;
      fetch_pc = p.next;
      block[k] = b;
      late = 0;
      if ((k == 0 && restart_next && $urandom_range(1) != 0) || $urandom_range(99) < 6)
        late = $urandom_range(5, 1);
      if (after_reset_next) late = 0;
      pred_store[ftq_id(idx)]   = p;
      pred_written[ftq_id(idx)] = 1;
      pred_visible[ftq_id(idx)] = cycle + late;
      if (late > 0) n_late_preds++;
      blocks_sent++;
    end
    fetch_entry = (fetch_entry + 1) % FTQ_ENTRIES;
    clear_next = 0;
    restart_next = 0;
    after_reset_next = 0;
    present_since = cycle;
    ftq_tick++;
  endtask

  // Like the cache's queue, the next pair's indices are known a cycle before it is presented, and
  // an empty input shows them too
  always_comb begin
    for (int k = 0; k < 2; k++) next_ftq[k] = '{entry: FTQ_ENTRY_W'(fetch_entry), pos: 1'(k)};
  end

  function automatic void idle_ftq();
    for (int k = 0; k < 2; k++) begin
      if (block[k].valid !== 1'b1) block[k].ftq = '{entry: FTQ_ENTRY_W'(fetch_entry), pos: 1'(k)};
    end
  endfunction

  function automatic void forget_predictions();
    for (int i = 0; i < FTQ_IDS; i++) pred_written[i] = 0;
  endfunction

  // FTQ read port, answered in the same cycle
  always @(ftq_rd_idx or ftq_tick) begin
    for (int k = 0; k < 2; k++) begin
      int id;
      ftq_pred_t p;
      p = '0;
      p.start = pc_t'({$urandom, $urandom});
      p.exit_valid = 1'($urandom);
      p.exit_slot = slot_t'($urandom);
      p.next = pc_t'({$urandom, $urandom});
      p.nslots = SLOT_CNT_W'($urandom);
      for (int slot = 0; slot < SLOTS; slot++) p.types[slot] = random_control();
      if (!$isunknown(ftq_rd_idx[k])) begin
        id = ftq_id(ftq_rd_idx[k]);
        if (pred_written[id] && cycle >= pred_visible[id]) p = pred_store[id];
      end
      ftq_rd[k] = p;
    end
  end

  // Redirect as lk_hist arbitrates it: back end or decode first, then align
  always_comb begin
    redirect = '0;
    if (rst_n === 1'b1) begin
      if (be_active) begin
        redirect = be_redirect;
      end else if (align_redirect.valid === 1'b1) begin
        redirect.valid       = 1'b1;
        redirect.src         = SRC_ALIGN;
        redirect.kind        = RD_BRANCH;
        redirect.ftq         = align_redirect.ftq;
        redirect.slot        = align_redirect.slot;
        redirect.taken       = align_redirect.taken;
        redirect.refetch     = align_redirect.refetch;
        redirect.clear_slots = align_redirect.clear_slots;
        redirect.ras_op      = align_redirect.ras_op;
        redirect.target      = {{(XLEN - PC_W) {1'b0}}, align_redirect.target};
        redirect.priv        = PRIV_M;
      end
    end
  end

  // Checks on the outputs
  function automatic string inst_text(inst_t i);
    return $sformatf(
        "pc %h rvc %0d raw %h ftq %0d.%0d slot %0d exit %0d next %h exc %0d/%0d/%0d",
        i.pc,
        i.rvc,
        i.raw,
        i.ftq.entry,
        i.ftq.pos,
        i.slot,
        i.is_exit,
        i.pred_next,
        i.exc.valid,
        i.exc.cause,
        i.exc.upper
    );
  endfunction

  function automatic void check_inst(inst_t got, exp_inst_t want, int lane);
    bit bad;
    inst_t w;
    w   = want.inst;
    bad = 0;
    if (got.pc !== w.pc || got.ftq !== w.ftq || got.exc.valid !== w.exc.valid) bad = 1;
    if (w.exc.valid && (got.exc.cause !== w.exc.cause || got.exc.upper !== w.exc.upper)) bad = 1;
    if (!(got.slot === w.slot || (want.slot_either && got.slot === want.slot_other))) bad = 1;
    if (want.check_raw) begin
      if (got.rvc !== w.rvc) bad = 1;
      if (w.rvc ? (got.raw[15:0] !== w.raw[15:0]) : (got.raw !== w.raw)) bad = 1;
    end
    if (want.check_raw_low && (got.rvc !== 1'b0 || got.raw[15:0] !== w.raw[15:0])) bad = 1;
    if (got.is_exit !== w.is_exit) bad = 1;
    if (want.check_next && got.pred_next !== w.pred_next) bad = 1;
    if (bad) begin
      string key;
      key = w.exc.valid ? "inst_fault" : (w.is_exit ? "inst_exit" : "inst");
      fail(key, $sformatf(
           "lane %0d block %0d\n  got      %s\n  expected %s",
           lane,
           want.block_id,
           inst_text(
               got
           ),
           inst_text(
               w
           )
           ));
    end
  endfunction

  function automatic void check_actual(align_actual_t got, exp_actual_t want, int lane);
    bit bad;
    string why;
    bad = 0;
    why = "";
    if (got.ftq !== want.actual.ftq) begin
      bad = 1;
      why = "ftq";
    end
    if (got.known !== want.actual.known) begin
      bad = 1;
      why = {why, " known"};
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!want.actual.known[slot]) continue;
      if (got.types[slot] !== want.actual.types[slot]) begin
        bad = 1;
        why = {why, $sformatf(" type[%0d]", slot)};
      end
      if (want.check_offset[slot]) begin
        n_offsets_checked++;
        if (got.offsets[slot] !== want.actual.offsets[slot]) begin
          bad = 1;
          why = {why, $sformatf(" offset[%0d]", slot)};
        end
      end
    end
    if (want.long_mode == 1 || (want.long_mode == 2 && got.long_valid === 1'b1)) begin
      if (want.long_mode == 1) n_long_checked++;
      if (got.long_valid !== 1'b1 || got.long_target !== want.actual.long_target ||
          got.long_slot !== want.actual.long_slot) begin
        bad = 1;
        why = {why, " long"};
      end
    end else if (want.long_mode == 0 && got.long_valid !== 1'b0) begin
      bad = 1;
      why = {why, " long_valid"};
    end
    if (bad) begin
      string types_got;
      string types_want;
      types_got  = "";
      types_want = "";
      for (int slot = 0; slot < SLOTS; slot++) begin
        types_got = {types_got, $sformatf(" %0d", got.types[slot])};
        types_want = {
          types_want, want.actual.known[slot] ? $sformatf(" %0d", want.actual.types[slot]) : " -"
        };
      end
      fail("actual", $sformatf(
           "lane %0d block %0d (%s)\n  got      ftq %0d.%0d known %b long %0d %h@%0d types%s\n  expected ftq %0d.%0d known %b long %0d %h@%0d types%s",
           lane,
           want.block_id,
           why,
           got.ftq.entry,
           got.ftq.pos,
           got.known,
           got.long_valid,
           got.long_target,
           got.long_slot,
           types_got,
           want.actual.ftq.entry,
           want.actual.ftq.pos,
           want.actual.known,
           want.long_mode,
           want.actual.long_target,
           want.actual.long_slot,
           types_want
           ));
    end
  endfunction

  function automatic string redirect_text(int_redirect_t r);
    return $sformatf(
        "ftq %0d.%0d slot %0d taken %0d refetch %0d clear %0d ras %0d target %h",
        r.ftq.entry,
        r.ftq.pos,
        r.slot,
        r.taken,
        r.refetch,
        r.clear_slots,
        r.ras_op,
        r.target
    );
  endfunction

  task automatic check_redirect(int_redirect_t got, exp_redirect_t want);
    bit bad;
    int_redirect_t w;
    w   = want.redirect;
    bad = 0;
    if (want.refetch_either && got.refetch === 1'b1) begin
      n_refetch_instead++;
      w.refetch = 1'b1;
      w.target = want.refetch_target;
      want.check_taken_ras = 0;
      model_carry = '0;
    end
    if (got.ftq !== w.ftq || got.refetch !== w.refetch || got.clear_slots !== w.clear_slots ||
        got.target !== w.target)
      bad = 1;
    if (!(got.slot === w.slot || (want.slot_either && got.slot === want.slot_other))) bad = 1;
    if (want.check_taken_ras && (got.taken !== w.taken || got.ras_op !== w.ras_op)) bad = 1;
    if (bad)
      fail({"redirect_", want.kind}, $sformatf(
           "%s redirect of block %0d\n  got      %s\n  expected %s%s",
           want.kind,
           want.block_id,
           redirect_text(
               got
           ),
           redirect_text(
               w
           ),
           want.slot_either ? $sformatf(
               " (or slot %0d)", want.slot_other
           ) : ""
           ));
  endtask

  // One accepted block through the model
  task automatic take_block(fetch_block_t b);
    block_result_t w;
    ftq_pred_t p;
    int id;
    id = ftq_id(b.ftq);
    if (!pred_written[id]) begin
      fail("tb", $sformatf("no prediction stored for ftq %0d", id));
      return;
    end
    p = pred_store[id];
    block_ids++;
    walk_block(b, p, model_carry, block_ids, w);
    n_blocks_walked++;
    model_carry = w.carry_out;
    for (int i = 0; i < w.inst_count; i++) exp_insts.push_back(w.insts[i]);
    exp_actuals.push_back(w.actual);
    if (w.straddle_in) begin
      n_straddle_block++;
      if (b.start[11:0] == 12'd0) n_straddle_page++;
    end
    if (w.ambiguous) n_ambiguous++;
    if (w.cond_class_only && !w.redirect_valid) n_class_only++;
    if (w.indirect_before_exit) n_indirect_before_exit++;
    for (int i = 0; i < w.inst_count; i++) if (w.insts[i].inst.is_exit) n_exits++;
    if (w.fault_hit) begin
      n_faults++;
      if (w.fault_upper) n_faults_upper++;
      dropping = 1;
      fault_pending = 1;
    end
    if (w.fence_hit) begin
      n_fences++;
      dropping = 1;
      fence_pending = 1;
      fence_wait = 1;
      fence_since = cycle;
      fence_block = block_ids;
      fence_written = -1;
      fence_taken_before = 0;
    end
    if (w.redirect_valid) begin
      if (w.fallthrough_cut_carry) n_fallthrough_cut_carry++;
      red_pending = 1;
      red_exp = w.redirect;
      red_since = cycle;
      dropping = 1;
      bump(w.redirect.kind);
    end
  endtask

  // Back-end or decode redirect: flush everything the model expects
  task automatic flush_model();
    exp_insts.delete();
    foreach (exp_actuals[i]) maybe_actuals.push_back(exp_actuals[i]);
    exp_actuals.delete();
    maybe_until = cycle + 1;
    red_pending = 0;
    dropping = 0;
    fault_pending = 0;
    fence_pending = 0;
    fence_wait = 0;
    model_carry = '0;
  endtask

  task automatic reset_model();
    exp_insts.delete();
    exp_actuals.delete();
    maybe_actuals.delete();
    red_pending = 0;
    dropping = 0;
    fault_pending = 0;
    fence_pending = 0;
    fence_wait = 0;
    model_carry = '0;
    be_due = -1;
  endtask

  // The o_actual of a block comes one cycle after align writes it, so ready must be low from now
  function automatic void note_fence_written(exp_actual_t want);
    if (fence_wait && fence_written < 0 && want.block_id == fence_block) fence_written = cycle;
  endfunction

  function automatic bit actual_matches(align_actual_t got, exp_actual_t want);
    return got.ftq === want.actual.ftq && got.known === want.actual.known;
  endfunction

  function automatic void trace_cycle();
    $display(
        "[%0d] block %0d/%0d ready %0d ftq %0d.%0d+%0d start %h rd_idx %0d.%0d/%0d valid %0d | redirect %0d src %0d tgt %h | dropping %0d carry %0d %h | exp %0d",
        cycle, block[0].valid, block[1].valid, block_ready, block[0].ftq.entry, block[0].ftq.pos,
        block[1].valid, block[0].start, ftq_rd_idx[0].entry, ftq_rd_idx[0].pos, ftq_rd_idx[1].pos,
        ftq_rd[0].valid, redirect.valid, redirect.src, redirect.target, dropping,
        model_carry.valid, model_carry.pc, exp_insts.size());
    if (block[0].valid) begin
      $display("      pred0 exit %0d@%0d next %h types %p", pred_store[ftq_id(block[0].ftq
               )].exit_valid, pred_store[ftq_id(block[0].ftq)].exit_slot, pred_store[ftq_id(
               block[0].ftq)].next, pred_store[ftq_id(block[0].ftq)].types);
      $display("      halves %h valid %b fault %p", block[0].half, block[0].half_valid,
               block[0].fault);
    end
    if (block[1].valid) begin
      $display("      pred1 exit %0d@%0d next %h start %h", pred_store[ftq_id(block[1].ftq
               )].exit_valid, pred_store[ftq_id(block[1].ftq)].exit_slot, pred_store[ftq_id(
               block[1].ftq)].next, block[1].start);
      $display("      halves %h valid %b", block[1].half, block[1].half_valid);
    end
    if (align_redirect.valid) $display("      align redirect %s", redirect_text(align_redirect));
    for (int lane = 0; lane < 2; lane++)
    if (actual[lane].valid)
      $display(
          "      actual[%0d] ftq %0d.%0d known %b",
          lane,
          actual[lane].ftq.entry,
          actual[lane].ftq.pos,
          actual[lane].known
      );
    for (int lane = 0; lane < DEC_WIDTH; lane++)
    if (inst_valid[lane])
      $display("      inst[%0d]%s %s", lane, inst_ready ? "*" : " ", inst_text(inst[lane]));
  endfunction

  // Everything that happens at the coming clock edge
  task automatic evaluate();
    bit moved;
    bit taken_now;
    bit any_redirect;
    logic [1:0] actual_ftq_seen;
    ftq_idx_t actual_ftq[2];

    // The aligner's reset register lags rst_n by a cycle, so the aligner is in reset from the
    // second cycle with rst_n low through the first with it high (releasing). The ready is
    // low in those cycles, and the other outputs, registers that reset clears, a cycle later.
    if (rst_n !== 1'b1 || releasing) begin
      head_held = 0;
      reset_cycles_seen++;
      if (reset_cycles_seen >= 2 && block_ready !== 1'b0)
        fail("reset", "o_block_ready high in reset");
      if (reset_cycles_seen >= 3) begin
        if (inst_valid !== '0) fail("reset", "o_inst_valid high in reset");
        if (align_redirect.valid !== 1'b0) fail("reset", "o_redirect valid in reset");
        if (actual[0].valid !== 1'b0 || actual[1].valid !== 1'b0)
          fail("reset", "o_actual valid in reset");
      end
      return;
    end
    reset_cycles_seen = 0;
    any_redirect = redirect.valid;
    moved = 0;
    if (cycle >= trace_from && cycle <= trace_to) trace_cycle();

    // Output sanity
    if ($isunknown(
            inst_valid
        ) || $isunknown(
            block_ready
        ) || $isunknown(
            align_redirect.valid
        ) || $isunknown(
            actual[0].valid
        ) || $isunknown(
            actual[1].valid
        ))
      fail("x", "unknown valid or ready");
    for (int lane = 1; lane < DEC_WIDTH; lane++)
      if (inst_valid[lane] === 1'b1 && inst_valid[lane-1] !== 1'b1)
        fail("lanes", $sformatf("o_inst_valid %b not contiguous", inst_valid));

    // Actual slot contents
    actual_ftq_seen = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (actual[lane].valid !== 1'b1) continue;
      moved = 1;
      actual_ftq_seen[lane] = 1'b1;
      actual_ftq[lane] = actual[lane].ftq;
      if (exp_actuals.size() != 0 && actual_matches(actual[lane], exp_actuals[0])) begin
        note_fence_written(exp_actuals[0]);
        check_actual(actual[lane], exp_actuals.pop_front(), lane);
        n_actuals++;
      end else begin
        int found;
        found = -1;
        if (cycle <= maybe_until)
          foreach (maybe_actuals[i])
          if (found < 0 && actual[lane].ftq === maybe_actuals[i].actual.ftq) found = i;
        if (found >= 0) begin
          check_actual(actual[lane], maybe_actuals[found], lane);
          maybe_actuals.delete(found);
        end else if (exp_actuals.size() != 0) begin
          note_fence_written(exp_actuals[0]);
          check_actual(actual[lane], exp_actuals.pop_front(), lane);
          n_actuals++;
        end else begin
          fail("actual_extra", $sformatf(
               "unexpected o_actual[%0d] for ftq %0d.%0d",
               lane,
               actual[lane].ftq.entry,
               actual[lane].ftq.pos
               ));
        end
      end
    end
    if (cycle > maybe_until) maybe_actuals.delete();

    // Align redirect
    if (align_redirect.valid === 1'b1) begin
      moved = 1;
      if (!red_pending) begin
        fail("redirect_extra", $sformatf(
             "unexpected align redirect %s", redirect_text(align_redirect)));
      end else begin
        bit seen;
        check_redirect(align_redirect, red_exp);
        seen = 0;
        for (int lane = 0; lane < 2; lane++)
        if (actual_ftq_seen[lane] && actual_ftq[lane] === align_redirect.ftq) seen = 1;
        if (!seen)
          fail("redirect_actual", $sformatf(
               "align redirect for ftq %0d.%0d without o_actual of that block in the same cycle",
               align_redirect.ftq.entry,
               align_redirect.ftq.pos
               ));
        red_pending = 0;
        if (be_active) n_align_lost++;
        else n_align_taken++;
      end
    end

    // Diagnostic only: the head lane should not change while it waits
    if (head_held && !any_redirect && inst_valid[0] === 1'b1 && inst[0] !== head_inst) begin
      n_head_changed++;
      if (n_head_changed <= MAX_PRINTED_PER_KEY)
        $display(
            "tb_lk_align: cycle %0d: waiting head lane changed from %s to %s",
            cycle,
            inst_text(
                head_inst
            ),
            inst_text(
                inst[0]
            )
        );
    end
    head_held = inst_valid[0] === 1'b1 && inst_ready !== 1'b1 && !any_redirect;
    head_inst = inst[0];

    // Instructions to decode
    if (inst_ready && inst_valid != '0 && !$isunknown(inst_valid)) begin
      moved = 1;
      if (!be_active) begin
        for (int lane = 0; lane < DEC_WIDTH; lane++) begin
          if (!inst_valid[lane]) continue;
          if (exp_insts.size() == 0) begin
            fail("inst_extra", $sformatf(
                 "unexpected instruction lane %0d: %s", lane, inst_text(inst[lane])));
            continue;
          end
          check_inst(inst[lane], exp_insts[0], lane);
          if (exp_insts[0].inst.exc.valid && fault_pending) begin
            fault_pending = 0;
            if (be_due < 0) be_due = cycle + $urandom_range(8, 1);
          end
          if (exp_insts[0].fence_i && fence_pending) begin
            fence_pending = 0;
            if (be_due < 0) be_due = cycle + $urandom_range(8, 1);
          end
          last_ftq_seen = inst[lane].ftq;
          void'(exp_insts.pop_front());
          n_insts++;
        end
      end
    end
    if (!inst_ready) n_stall_cycles++;

    // Block handed over
    taken_now = block[0].valid && block_ready === 1'b1;
    if (taken_now && fence_wait) begin
      if (fence_written >= 0)
        fail("fence_taken", $sformatf(
             "block %h taken %0d cycles after the fence.i block was written, before a redirect",
             block[0].start,
             cycle - fence_written + 1
             ));
      else if (++fence_taken_before > 1)
        fail("fence_taken", $sformatf(
             "block %h is the second taken after the fence.i block (taken %0d cycles before)",
             block[0].start,
             cycle - fence_since
             ));
      else n_fence_dropped++;
    end
    if (taken_now) begin
      moved = 1;
      if (cycle == first_cycle_after_reset) n_first_taken++;
      if (block[1].valid) n_pairs++;
      if (any_redirect || dropping) begin
        n_blocks_dropped++;
      end else begin
        take_block(block[0]);
        if (block[1].valid) begin
          if (dropping) n_blocks_dropped++;
          else take_block(block[1]);
        end
      end
    end

    // Redirect taken this cycle
    if (any_redirect) begin
      moved = 1;
      fence_wait = 0;
      if (redirect.src == SRC_ALIGN) begin
        dropping   = 0;
        clear_next = int'(align_redirect.clear_slots);
      end else begin
        if (redirect.src == SRC_BE) n_be++;
        else n_dec++;
        flush_model();
        clear_next = 0;
      end
      restart_pending = 1;
      restart_pc = redirect.target[PC_W-1:0];
      restart_entry = (int'(redirect.ftq.entry) + 1) % FTQ_ENTRIES;
    end else if (taken_now) begin
      block_taken = 1;
    end

    if (moved) last_progress = cycle;
  endtask

  task automatic start_be_redirect();
    be_redirect = '0;
    be_redirect.valid = 1'b1;
    be_redirect.src = $urandom_range(1) != 0 ? SRC_BE : SRC_DEC;
    be_redirect.kind = be_redirect.src == SRC_BE ? rd_kind_e'($urandom_range(4)) : RD_BRANCH;
    be_redirect.ftq = last_ftq_seen;
    be_redirect.slot = slot_t'($urandom);
    be_redirect.taken = 1'($urandom);
    be_redirect.target = {{(XLEN - PC_W) {1'b0}}, random_start()};
    be_redirect.priv = PRIV_M;
    be_active = 1;
  endtask

  // Inputs for the next cycle
  task automatic drive();
    be_active   = 0;
    be_redirect = '0;

    // Outcome of the last edge on the fetch side
    if (restart_pending) begin
      forget_predictions();
      fetch_pc = restart_pc;
      fetch_entry = restart_entry;
      gen_carry = model_carry;
      restart_next = 1;
      restart_wait = $urandom_range(5, 2);
      block = '0;
    end else if (block_taken) begin
      block = '0;
    end
    restart_pending = 0;
    block_taken = 0;

    // Decode backpressure
    if (cycle >= ready_mode_until) begin
      ready_mode = (finishing || never_stall) ? 0 : $urandom_range(3);
      ready_mode_until = cycle + $urandom_range(600, 100);
    end
    case (ready_mode)
      0: inst_ready = 1'b1;
      1: inst_ready = $urandom_range(99) < 70;
      2: inst_ready = $urandom_range(99) < 25;
      default: begin
        if (cycle >= stall_until + 40) stall_until = cycle + $urandom_range(60, 10);
        inst_ready = cycle >= stall_until;
      end
    endcase
    if (finishing) inst_ready = 1'b1;

    // Back-end and decode redirects: random, against a raised align redirect, after a fault
    if (!finishing) begin
      if (align_redirect.valid === 1'b1 && $urandom_range(99) < 12) start_be_redirect();
      else if ($urandom_range(999) < 4) start_be_redirect();
    end
    if (!be_active && be_due >= 0 && cycle >= be_due) start_be_redirect();
    if (be_active) be_due = -1;
    if (!be_active && red_pending && cycle - red_since > REDIRECT_LATE_CYCLES) begin
      fail("redirect_missing", $sformatf(
           "%s redirect of block %0d never raised", red_exp.kind, red_exp.block_id));
      red_pending = 0;
      start_be_redirect();
    end
    if (!be_active && dropping && !red_pending && !fault_pending && !fence_pending && be_due < 0)
      be_due = cycle + 1;

    // Fetch side
    if (block[0].valid !== 1'b1) begin
      if (restart_wait > 0) restart_wait--;
      if (restart_wait == 0 && (blocks_sent < blocks_target) && $urandom_range(99) < 85)
        present_blocks();
    end
    idle_ftq();
  endtask

  task automatic do_reset(int length);
    rst_n = 1'b0;
    fetch_entry = 0;
    block = '0;
    block[0] = build_block(random_start(), '0);
    block[0].valid = 1'b1;
    block[1].ftq = '{entry: '0, pos: 1'b1};
    be_active = 0;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      evaluate();
      @(posedge clk);
      #1;
      cycle++;
    end
    rst_n = 1'b1;
    releasing = 1;
    @(negedge clk);
    evaluate();
    @(posedge clk);
    #1;
    cycle++;
    releasing = 0;
    reset_model();
    forget_predictions();
    fetch_pc = random_start();
    fetch_entry = 0;
    gen_carry = '0;
    clear_next = 0;
    restart_wait = 0;
    restart_next = 1;
    after_reset_next = 1;
    first_cycle_after_reset = cycle;
    block = '0;
    present_blocks();
    n_first_after_reset++;
    restart_pending = 0;
    block_taken = 0;
    inst_ready = 1'b1;
  endtask

  initial begin
    int next_reset;
    if (!$value$plusargs("BLOCKS=%d", blocks_target)) blocks_target = 60000;
    if (!$value$plusargs("RESET_EVERY=%d", reset_every)) reset_every = 6000;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    never_stall = $test$plusargs("NEVER_STALL");
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    errors = 0;
    cycle = 0;
    finishing = 0;
    ftq_tick = 0;
    block_ids = 0;
    blocks_sent = 0;
    last_ftq_seen = '0;
    ready_mode = 0;
    ready_mode_until = 0;
    stall_until = 0;
    maybe_until = -1;
    be_due = -1;
    be_active = 0;
    be_redirect = '0;
    inst_ready = 1'b1;
    block = '0;
    rst_n = 1'b0;
    forget_predictions();
    reset_model();
    build_image();
    $display("tb_lk_align: image at %h, %0d blocks, reset every ~%0d cycles", base, blocks_target,
             reset_every);

    @(posedge clk);
    #1;
    do_reset(6);
    next_reset = cycle + $urandom_range(reset_every, reset_every / 2);

    while (!finishing || (exp_insts.size() != 0 || red_pending || exp_actuals.size() != 0 ||
                          fault_pending || fence_pending) && cycle - last_progress < DRAIN_CYCLES) begin
      @(negedge clk);
      evaluate();
      if (cycle - last_progress > HANG_CYCLES &&
          (exp_insts.size() != 0 || red_pending || exp_actuals.size() != 0 ||
           (block[0].valid && cycle - present_since > HANG_CYCLES))) begin
        fail("hang", $sformatf(
             "no progress for %0d cycles: %0d instructions, %0d actuals pending",
             HANG_CYCLES,
             exp_insts.size(),
             exp_actuals.size()
             ));
        $fatal(1, "tb_lk_align: FAIL watchdog");
      end
      @(posedge clk);
      #1;
      cycle++;
      if (!finishing && blocks_sent >= blocks_target) begin
        finishing = 1;
        last_progress = cycle;
      end
      if (!finishing && cycle >= next_reset) begin
        n_resets++;
        do_reset($urandom_range(5, 1));
        next_reset = cycle + $urandom_range(reset_every, reset_every / 2);
        continue;
      end
      drive();
      ftq_tick++;
    end
    repeat (4) begin
      @(negedge clk);
      evaluate();
      @(posedge clk);
      #1;
      cycle++;
      drive();
      ftq_tick++;
    end
    finish_run();
  end

  task automatic expect_at_least(string what, int got, int floor);
    if (got < floor) fail("coverage", $sformatf("%s: %0d, needs at least %0d", what, got, floor));
  endtask

  task automatic finish_run();
    string kinds;
    if (exp_insts.size() != 0)
      fail("drain", $sformatf(
           "%0d expected instructions never delivered, first %s",
           exp_insts.size(),
           inst_text(
               exp_insts[0].inst
           )
           ));
    if (exp_actuals.size() != 0)
      fail("drain", $sformatf("%0d expected o_actual never seen", exp_actuals.size()));
    if (red_pending) fail("drain", $sformatf("%s redirect never raised", red_exp.kind));

    kinds = "";
    foreach (n_redirect_kind[k]) kinds = {kinds, $sformatf(" %s=%0d", k, n_redirect_kind[k])};
    $display("tb_lk_align: %0d cycles, %0d blocks walked, %0d dropped, %0d pairs, %0d late", cycle,
             n_blocks_walked, n_blocks_dropped, n_pairs, n_late_preds);
    $display("tb_lk_align: %0d instructions, %0d exits, %0d actuals, %0d long targets, %0d offsets",
             n_insts, n_exits, n_actuals, n_long_checked, n_offsets_checked);
    $display("tb_lk_align: align redirects%s", kinds);
    $display("tb_lk_align: taken %0d, lost to back end %0d, back end %0d, decode %0d, resets %0d",
             n_align_taken, n_align_lost, n_be, n_dec, n_resets);
    $display(
        "tb_lk_align: straddles %0d (page %0d), faults %0d (upper %0d), fence.i cuts %0d (one block taken after %0d), class only %0d, indirect before exit %0d, cut with carry %0d (refetched %0d), first after reset %0d (taken there %0d), stall cycles %0d, ambiguous %0d, head changed while waiting %0d",
        n_straddle_block, n_straddle_page, n_faults, n_faults_upper, n_fences, n_fence_dropped,
        n_class_only, n_indirect_before_exit, n_fallthrough_cut_carry, n_refetch_instead,
        n_first_after_reset, n_first_taken, n_stall_cycles, n_ambiguous, n_head_changed);

    // The traffic must have reached every case
    expect_at_least("instructions", n_insts, blocks_target);
    expect_at_least("actuals", n_actuals, blocks_target / 4);
    expect_at_least("long targets", n_long_checked, 200);
    expect_at_least("offsets", n_offsets_checked, 200);
    expect_at_least("pairs", n_pairs, blocks_target / 10);
    expect_at_least("late predictions", n_late_preds, 100);
    expect_at_least("unpredicted jumps", kind_count("unpredicted_jump"), 50);
    expect_at_least("unpredicted calls", kind_count("unpredicted_call"), 20);
    expect_at_least("false exits", kind_count("false_exit"), 50);
    expect_at_least("false exits on a first half", kind_count("false_exit_first_half"), 20);
    expect_at_least("false exits on a last-slot half", kind_count("false_exit_last_half"), 3);
    expect_at_least("missed conditionals", kind_count("cond_missed"), 50);
    expect_at_least("false conditional slots", kind_count("cond_false_slot"), 50);
    expect_at_least("stack actions", kind_count("stack_action"), 30);
    expect_at_least("align redirects taken", n_align_taken, 200);
    expect_at_least("align redirects lost", n_align_lost, 3);
    expect_at_least("back-end redirects", n_be, 20);
    expect_at_least("decode redirects", n_dec, 20);
    expect_at_least("resets", n_resets, 2);
    expect_at_least("blocks in the first cycle after reset", n_first_after_reset, 2);
    expect_at_least("straddles", n_straddle_block, 200);
    expect_at_least("page straddles", n_straddle_page, 10);
    expect_at_least("faults", n_faults, 20);
    expect_at_least("upper faults", n_faults_upper, 5);
    expect_at_least("fence.i cuts", n_fences, 3);
    expect_at_least("class-only differences", n_class_only, 20);
    expect_at_least("indirect before exit", n_indirect_before_exit, 20);
    if (!never_stall) expect_at_least("stall cycles", n_stall_cycles, 1000);

    if (errors == 0) $display("tb_lk_align: PASS");
    else begin
      foreach (err_by_key[k]) $display("tb_lk_align: %0d errors of kind %s", err_by_key[k], k);
      $display("tb_lk_align: FAIL %0d errors", errors);
      $fatal(1, "tb_lk_align: FAIL");
    end
    $finish;
  endtask

endmodule
