// lk_dec testbench against the reference decode model

module tb_lk_dec;
  import lk_pkg::*;
  import lk_dec_model_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_WORDS = 120000;
  localparam int MIXED_BUNDLES = 3000;
  localparam int REDIRECT_WINDOW = 3;
  localparam int MAX_PRINTED_PER_KEY = 4;
  localparam int HALFWORDS = 49152;

  // Fewer would mean the traffic went wrong, not that the decoder is right
  localparam int MIN_DIRECTED = 300;
  localparam int MIN_RANDOM = RANDOM_WORDS;
  localparam int MIN_DEC_REDIRECTS = 100;
  localparam int MIN_FAULTS = 100;
  localparam int MIN_STALLS = 1000;

  typedef enum int {
    CHECK_FULL,
    CHECK_ILLEGAL32,
    CHECK_ILLEGAL16,
    CHECK_FAULT,
    CHECK_BAD_TARGET
  } check_e;

  typedef struct {
    logic [DEC_WIDTH-1:0] valid;
    uop_t                 uop[DEC_WIDTH];
    check_e               check[DEC_WIDTH];
    string                name[DEC_WIDTH];
    string                kind[DEC_WIDTH];
    int                   phase;
  } bundle_t;

  typedef struct {
    int_redirect_t redirect;
    int            deadline;
  } exp_redirect_t;

  logic clk;
  logic rst_n;
  redirect_t redirect;
  redirect_t be_redirect;
  restart_t restart;
  logic sv39;
  inst_t [DEC_WIDTH-1:0] inst;
  logic [DEC_WIDTH-1:0] inst_valid;
  logic inst_ready;
  int_redirect_t dec_redirect;
  uop_t [DEC_WIDTH-1:0] uop;
  logic [DEC_WIDTH-1:0] uop_valid;
  logic uop_ready;

  lk_dec u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_redirect  (redirect),
      .i_restart   (restart),
      .i_sv39      (sv39),
      .i_inst      (inst),
      .i_inst_valid(inst_valid),
      .o_inst_ready(inst_ready),
      .o_redirect  (dec_redirect),
      .o_uop       (uop),
      .o_uop_valid (uop_valid),
      .i_uop_ready (uop_ready)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // Redirect arbitration as lk_hist does it: back end first, then decode
  always_comb begin
    redirect = be_redirect;
    if (!be_redirect.valid && dec_redirect.valid) begin
      redirect             = '0;
      redirect.valid       = 1'b1;
      redirect.src         = SRC_DEC;
      redirect.kind        = RD_BRANCH;
      redirect.ftq         = dec_redirect.ftq;
      redirect.slot        = dec_redirect.slot;
      redirect.taken       = dec_redirect.taken;
      redirect.refetch     = dec_redirect.refetch;
      redirect.clear_slots = dec_redirect.clear_slots;
      redirect.ras_op      = dec_redirect.ras_op;
      redirect.target      = {{(XLEN - PC_W) {1'b0}}, dec_redirect.target};
      redirect.priv        = PRIV_M;
    end
  end

  // Scoreboard state
  bundle_t exp_bundles[$];
  exp_redirect_t exp_redirects[$];
  bit blocked;
  int phase;
  int cycle;
  int reset_cycles;
  int errors;
  int lanes_checked[8];
  int dec_redirects_seen;
  int faults_sent;
  int stalls_seen;
  int accepted_bundles;
  int err_by_key[string];
  int ready_pct;
  bit drain;

  function automatic logic [XLEN-1:0] extend(pc_t pc);
    if (sv39) return {{(XLEN - PC_W) {pc[PC_W-1]}}, pc};
    return {{(XLEN - PC_W) {1'b0}}, pc};
  endfunction

  function automatic void fail(string key, string msg);
    errors++;
    if (err_by_key.exists(key)) err_by_key[key]++;
    else err_by_key[key] = 1;
    if (err_by_key[key] <= MAX_PRINTED_PER_KEY) $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Expected bundle for an accepted input bundle
  task automatic accept_bundle(inst_t [DEC_WIDTH-1:0] in, logic [DEC_WIDTH-1:0] in_valid);
    bundle_t b;
    ref_dec_t d;
    logic [39:0] target;
    bit cut;
    accepted_bundles++;
    b.valid = '0;
    b.phase = phase;
    cut = 0;
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      b.uop[lane]   = '0;
      b.check[lane] = CHECK_FULL;
      b.name[lane]  = "";
      b.kind[lane]  = "";
      if (!in_valid[lane] || cut || blocked) continue;
      b.valid[lane] = 1'b1;
      d = decode(in[lane].raw, in[lane].rvc);
      b.uop[lane].pc = extend(in[lane].pc);
      b.uop[lane].pred_next = extend(in[lane].pred_next);
      b.uop[lane].ftq = in[lane].ftq;
      b.uop[lane].slot = in[lane].slot;
      b.uop[lane].rvc = in[lane].rvc;
      b.uop[lane].raw = in[lane].raw;
      b.kind[lane] = d.name;
      b.name[lane] = $sformatf(
          "%s %h%s",
          d.name,
          in[lane].rvc ? in[lane].raw[15:0] : in[lane].raw,
          in[lane].rvc ? "(c)" : ""
      );
      if (in[lane].exc.valid) begin
        b.check[lane] = CHECK_FAULT;
        b.uop[lane].cls = UOP_ILLEGAL;
        b.uop[lane].exc = in[lane].exc;
        b.name[lane] = {"fetch fault on ", b.name[lane]};
        b.kind[lane] = "fetch fault";
        cut = 1;
        blocked = 1;
        continue;
      end
      b.uop[lane].inst = d.legal ? d.inst : in[lane].raw;
      b.uop[lane].cls = d.cls;
      b.uop[lane].funct3 = b.uop[lane].inst[14:12];
      b.uop[lane].funct7 = b.uop[lane].inst[31:25];
      b.uop[lane].rd = b.uop[lane].inst[11:7];
      b.uop[lane].rs1 = b.uop[lane].inst[19:15];
      b.uop[lane].rs2 = b.uop[lane].inst[24:20];
      b.uop[lane].rs3 = b.uop[lane].inst[31:27];
      b.uop[lane].rd_valid = d.rd_valid;
      b.uop[lane].rs1_valid = d.rs1_valid;
      b.uop[lane].rs2_valid = d.rs2_valid;
      b.uop[lane].rs3_valid = d.rs3_valid;
      b.uop[lane].rd_fp = d.rd_fp;
      b.uop[lane].rs1_fp = d.rs1_fp;
      b.uop[lane].rs2_fp = d.rs2_fp;
      b.uop[lane].imm = d.imm;
      if (!d.legal) begin
        b.check[lane]   = in[lane].rvc ? CHECK_ILLEGAL16 : CHECK_ILLEGAL32;
        b.uop[lane].exc = '{valid: 1'b1, cause: CAUSE_ILLEGAL, upper: 1'b0};
        continue;
      end

      // Direct target check at the exit
      if (in[lane].is_exit && d.cls inside {UOP_BRANCH, UOP_JAL}) begin
        target = in[lane].pc + d.imm[PC_W-1:0];
        if (target != in[lane].pred_next) begin
          exp_redirect_t r;
          r.redirect = '0;
          r.redirect.valid = 1'b1;
          r.redirect.ftq = in[lane].ftq;
          r.redirect.slot = in[lane].slot;
          r.redirect.taken = 1'b1;
          r.redirect.ras_op = jal_ras_op(d.inst);
          r.redirect.target = target;
          r.deadline = cycle + REDIRECT_WINDOW;
          exp_redirects.push_back(r);
          cut = 1;
        end
      end
    end
    if (b.valid != '0) exp_bundles.push_back(b);
  endtask

  function automatic void compare_lane(uop_t got, uop_t exp, check_e check, string kind,
                                       string name, int lane);
    string where;
    where = $sformatf("lane %0d %s", lane, name);

    // Fields checked for every lane
    if (got.pc !== exp.pc) fail("pc", $sformatf("%s: pc %h, expected %h", where, got.pc, exp.pc));
    if (got.exc !== exp.exc)
      fail({"exc ", kind}, $sformatf("%s: exc %p, expected %p", where, got.exc, exp.exc));
    if (got.cls !== exp.cls)
      fail({"cls ", kind}, $sformatf(
           "%s: cls %s, expected %s", where, got.cls.name(), exp.cls.name()));
    if ({got.rd_valid, got.rs1_valid, got.rs2_valid, got.rs3_valid} !==
        {exp.rd_valid, exp.rs1_valid, exp.rs2_valid, exp.rs3_valid})
      fail({"valid ", kind}, $sformatf(
           "%s: rd/rs1/rs2/rs3 valid %b%b%b%b, expected %b%b%b%b",
           where,
           got.rd_valid,
           got.rs1_valid,
           got.rs2_valid,
           got.rs3_valid,
           exp.rd_valid,
           exp.rs1_valid,
           exp.rs2_valid,
           exp.rs3_valid
           ));
    if (check == CHECK_BAD_TARGET) return;
    if (got.pred_next !== exp.pred_next)
      fail("pred_next", $sformatf(
           "%s: pred_next %h, expected %h", where, got.pred_next, exp.pred_next));
    if (got.ftq !== exp.ftq || got.slot !== exp.slot)
      fail("ftq/slot", $sformatf(
           "%s: ftq %h slot %0d, expected %h %0d", where, got.ftq, got.slot, exp.ftq, exp.slot));
    if (got.rvc !== exp.rvc || got.raw !== exp.raw)
      fail("rvc/raw", $sformatf(
           "%s: rvc %b raw %h, expected %b %h", where, got.rvc, got.raw, exp.rvc, exp.raw));
    if (check inside {CHECK_FAULT, CHECK_ILLEGAL16}) return;

    // Fields of the expanded instruction
    if (got.inst !== exp.inst)
      fail({"inst ", kind}, $sformatf("%s: inst %h, expected %h", where, got.inst, exp.inst));
    if (got.funct3 !== exp.funct3 || got.funct7 !== exp.funct7 || got.rd !== exp.rd ||
        got.rs1 !== exp.rs1 || got.rs2 !== exp.rs2 || got.rs3 !== exp.rs3)
      fail({"fields ", kind}, $sformatf(
           "%s: f3 %h f7 %h rd %0d rs1 %0d rs2 %0d rs3 %0d, expected %h %h %0d %0d %0d %0d",
           where,
           got.funct3,
           got.funct7,
           got.rd,
           got.rs1,
           got.rs2,
           got.rs3,
           exp.funct3,
           exp.funct7,
           exp.rd,
           exp.rs1,
           exp.rs2,
           exp.rs3
           ));
    if (check == CHECK_ILLEGAL32) return;
    if (got.imm !== exp.imm)
      fail({"imm ", kind}, $sformatf("%s: imm %h, expected %h", where, got.imm, exp.imm));
    if ((exp.rd_valid && got.rd_fp !== exp.rd_fp) || (exp.rs1_valid && got.rs1_fp !== exp.rs1_fp) ||
        (exp.rs2_valid && got.rs2_fp !== exp.rs2_fp))
      fail({"fp ", kind}, $sformatf(
           "%s: rd/rs1/rs2 fp %b%b%b, expected %b%b%b",
           where,
           got.rd_fp,
           got.rs1_fp,
           got.rs2_fp,
           exp.rd_fp,
           exp.rs1_fp,
           exp.rs2_fp
           ));
  endfunction

  // Monitor: handshakes, stability, decode redirects
  logic [DEC_WIDTH-1:0] held_valid;
  uop_t [DEC_WIDTH-1:0] held_uop;
  bit held;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    // Decode is in reset a cycle after rst_n: the micro-op valid is low from the second cycle
    // with rst_n low through the first with it high, the redirect register from the third
    if (!rst_n) begin
      if (reset_cycles >= 1 && uop_valid !== '0) fail("reset", "o_uop_valid high in reset");
      if (reset_cycles >= 2 && dec_redirect.valid !== 1'b0)
        fail("reset", "o_redirect valid in reset");
      reset_cycles++;
      held = 0;
    end else if (reset_cycles > 0) begin
      if (uop_valid !== '0) fail("reset", "o_uop_valid high in the last cycle of reset");
      reset_cycles = 0;
    end else begin
      // Contiguous valid lanes
      if ((uop_valid & (uop_valid + 1'b1)) !== '0)
        fail("contiguous", $sformatf("o_uop_valid %b not contiguous from lane 0", uop_valid));

      // Held bundle stays unchanged
      if (held && !be_redirect.valid) begin
        if (uop_valid !== held_valid) fail("stable", "o_uop_valid changed while stalled");
        for (int lane = 0; lane < DEC_WIDTH; lane++)
        if (held_valid[lane] && uop[lane] !== held_uop[lane])
          fail("stable", $sformatf("lane %0d changed while stalled", lane));
      end
      held = (uop_valid != '0) && !uop_ready && !be_redirect.valid;
      if (held) stalls_seen++;
      held_valid = uop_valid;
      held_uop   = uop;

      // Bundle moves
      if (be_redirect.valid) begin
        exp_bundles.delete();
        blocked = 0;
      end else if ((uop_valid != '0) && uop_ready) begin
        if (exp_bundles.size() == 0) begin
          fail("unexpected", $sformatf(
               "unexpected bundle, valid %b, lane 0 pc %h", uop_valid, uop[0].pc));
        end else begin
          bundle_t b;
          b = exp_bundles.pop_front();
          if (uop_valid !== b.valid)
            fail("lanes", $sformatf(
                 "bundle valid %b, expected %b (lane 0 %s)", uop_valid, b.valid, b.name[0]));
          for (int lane = 0; lane < DEC_WIDTH; lane++)
          if (b.valid[lane] && uop_valid[lane]) begin
            compare_lane(uop[lane], b.uop[lane], b.check[lane], b.kind[lane], b.name[lane], lane);
            lanes_checked[b.phase]++;
          end
        end
      end

      // Decode redirect
      if (dec_redirect.valid === 1'b1) begin
        dec_redirects_seen++;
        if (exp_redirects.size() == 0) begin
          fail("redirect", $sformatf("unexpected decode redirect %p", dec_redirect));
        end else begin
          exp_redirect_t r;
          r = exp_redirects.pop_front();
          if (dec_redirect !== r.redirect)
            fail("redirect", $sformatf("decode redirect %p, expected %p", dec_redirect, r.redirect
                 ));
        end
      end else if (dec_redirect.valid !== 1'b0) begin
        fail("redirect", "o_redirect.valid unknown");
      end
      if (exp_redirects.size() != 0 && cycle > exp_redirects[0].deadline) begin
        fail("redirect", $sformatf("decode redirect to %h missing", exp_redirects[0].redirect.target
             ));
        void'(exp_redirects.pop_front());
      end

      // Input acceptance
      if ((inst_valid != '0) && inst_ready === 1'b1) accept_bundle(inst, inst_valid);
    end
  end

  // Rename backpressure
  always @(posedge clk) begin
    #1;
    uop_ready <= drain || ($urandom_range(99) < ready_pct);
  end

  // Stimulus helpers
  function automatic inst_t make_lane(logic [31:0] raw, logic rvc, pc_t pc);
    inst_t l;
    l = '0;
    l.pc = pc;
    l.rvc = rvc;
    l.raw = rvc ? {16'd0, raw[15:0]} : raw;
    l.ftq = ftq_idx_t'($urandom);
    l.slot = slot_t'($urandom);
    l.pred_next = pc + (rvc ? 2 : 4);
    return l;
  endfunction

  function automatic pc_t random_pc();
    pc_t pc;
    pc = {$urandom, $urandom};
    pc[0] = 1'b0;
    return pc;
  endfunction

  task automatic idle_inputs();
    inst_valid = '0;
    inst = '0;
  endtask

  // Present one bundle until it is accepted
  task automatic send(inst_t lanes[DEC_WIDTH], int count);
    int waited;
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      inst[lane] = lanes[lane];
      inst_valid[lane] = lane < count;
    end
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (inst_ready !== 1'b1);
    #1;
    idle_inputs();
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic wait_empty();
    int guard;
    guard = 0;
    while ((exp_bundles.size() != 0 || uop_valid != '0 || exp_redirects.size() != 0) &&
           guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    #1;
    if (guard >= 2000) fail("drain", "decoder did not drain");
  endtask

  task automatic send_be_redirect(pc_t target);
    be_redirect        = '0;
    be_redirect.valid  = 1'b1;
    be_redirect.src    = SRC_BE;
    be_redirect.kind   = RD_BRANCH;
    be_redirect.target = {{(XLEN - PC_W) {1'b0}}, target};
    be_redirect.priv   = PRIV_M;
    restart            = '0;
    restart.valid      = 1'b1;
    restart.pc         = target;
    @(posedge clk);
    #1;
    be_redirect = '0;
    restart     = '0;
  endtask

  // Send a stream of encodings in bundles of random width
  task automatic send_stream(logic [31:0] words[$], logic rvc_flags[$], bit full_width);
    inst_t lanes[DEC_WIDTH];
    pc_t pc;
    int idx;
    int count;
    idx = 0;
    pc  = random_pc();
    while (idx < words.size()) begin
      count = full_width ? DEC_WIDTH : $urandom_range(DEC_WIDTH, 1);
      if (count > words.size() - idx) count = words.size() - idx;
      for (int lane = 0; lane < DEC_WIDTH; lane++) begin
        if (lane < count) begin
          lanes[lane] = make_lane(words[idx], rvc_flags[idx], pc);
          pc = lanes[lane].pred_next;
          idx++;
        end else begin
          lanes[lane] = '0;
        end
      end
      send(lanes, count);
      if ($urandom_range(15) == 0) pc = random_pc();
    end
  endtask

  // Directed encodings, several per class, legal and illegal
  task automatic directed_list(ref logic [31:0] words[$]);
    logic [ 4:0] regs[4] = '{5'd0, 5'd1, 5'd17, 5'd31};
    logic [11:0] imms[4] = '{12'h000, 12'h7ff, 12'h800, 12'hfff};
    foreach (regs[r]) begin
      foreach (imms[i]) begin
        logic [4:0] a;
        logic [4:0] b;
        logic [4:0] c;
        a = regs[r];
        b = regs[(r+1)%4];
        c = regs[(r+2)%4];
        // Base integer
        words.push_back(enc_u({imms[i], 8'h5a}, a, OP_LUI));
        words.push_back(enc_u({imms[i], 8'ha5}, a, OP_AUIPC));
        words.push_back(enc_j({imms[i][11], imms[i], 8'h3c}, a, OP_JAL));
        words.push_back(enc_i(imms[i], b, 3'b000, a, OP_JALR));
        for (int f3 = 0; f3 < 8; f3++) begin
          words.push_back(enc_b({imms[i], 1'b0}, c, b, 3'(f3), OP_BRANCH));
          words.push_back(enc_i(imms[i], b, 3'(f3), a, OP_LOAD));
          words.push_back(enc_s(imms[i], c, b, 3'(f3), OP_STORE));
          words.push_back(enc_i(imms[i], b, 3'(f3), a, OP_OP_IMM));
          words.push_back(enc_i(imms[i], b, 3'(f3), a, OP_OP_IMM_32));
          words.push_back(enc_i(imms[i], b, 3'(f3), a, OP_LOAD_FP));
          words.push_back(enc_s(imms[i], c, b, 3'(f3), OP_STORE_FP));
          words.push_back(enc_i(imms[i], b, 3'(f3), a, OP_MISC_MEM));
          words.push_back(enc_i(imms[i], b, 3'(f3), a, OP_SYSTEM));
          foreach (imms[k]) begin
            words.push_back(enc_r(imms[k][6:0], c, b, 3'(f3), a, OP_OP));
            words.push_back(enc_r(imms[k][6:0], c, b, 3'(f3), a, OP_OP_32));
          end
          words.push_back(enc_r(7'b0100000, c, b, 3'(f3), a, OP_OP));
          words.push_back(enc_r(7'b0100000, c, b, 3'(f3), a, OP_OP_32));
          words.push_back(enc_r(7'b0000001, c, b, 3'(f3), a, OP_OP));
          words.push_back(enc_r(7'b0000001, c, b, 3'(f3), a, OP_OP_32));
        end
        // Shifts
        words.push_back(enc_i({6'b000000, imms[i][5:0]}, b, 3'b001, a, OP_OP_IMM));
        words.push_back(enc_i({6'b010000, imms[i][5:0]}, b, 3'b101, a, OP_OP_IMM));
        words.push_back(enc_i({6'b000000, imms[i][5:0]}, b, 3'b101, a, OP_OP_IMM));
        words.push_back(enc_i({6'b010000, imms[i][5:0]}, b, 3'b001, a, OP_OP_IMM));
        words.push_back(enc_i({7'b0100000, imms[i][4:0]}, b, 3'b101, a, OP_OP_IMM_32));
        words.push_back(enc_i({7'b0000000, imms[i][4:0]}, b, 3'b001, a, OP_OP_IMM_32));
        words.push_back(enc_i({7'b0000001, imms[i][4:0]}, b, 3'b101, a, OP_OP_IMM_32));
        // Atomics
        for (int f5 = 0; f5 < 32; f5++) begin
          words.push_back(enc_r({5'(f5), imms[i][1:0]}, c, b, 3'b010, a, OP_AMO));
          words.push_back(enc_r({5'(f5), imms[i][1:0]}, c, b, 3'b011, a, OP_AMO));
        end
        words.push_back(enc_r({5'b00010, 2'b11}, 5'd0, b, 3'b011, a, OP_AMO));
        words.push_back(enc_r({5'b00000, 2'b00}, c, b, 3'b001, a, OP_AMO));
        // CSR, every funct3
        for (int f3 = 0; f3 < 8; f3++)
        words.push_back(enc_i(imms[i] ^ 12'h180, b, 3'(f3), a, OP_SYSTEM));
        // FP computational, every funct5 and format
        for (int f5 = 0; f5 < 32; f5++) begin
          for (int fmt = 0; fmt < 4; fmt++) begin
            words.push_back(enc_r({5'(f5), 2'(fmt)}, c, b, imms[i][2:0], a, OP_OP_FP));
            words.push_back(enc_r({5'(f5), 2'(fmt)}, 5'(imms[i][1:0]), b, imms[i][2:0], a, OP_OP_FP
                            ));
          end
        end
        // FMA, every format and rounding mode
        for (int rm = 0; rm < 8; rm++) begin
          for (int fmt = 0; fmt < 4; fmt++) begin
            words.push_back(enc_r({c, 2'(fmt)}, b, a, 3'(rm), c, OP_MADD));
            words.push_back(enc_r({a, 2'(fmt)}, b, c, 3'(rm), a, OP_MSUB));
            words.push_back(enc_r({b, 2'(fmt)}, a, c, 3'(rm), b, OP_NMSUB));
            words.push_back(enc_r({c, 2'(fmt)}, c, a, 3'(rm), b, OP_NMADD));
          end
        end
      end
    end

    // Every FP operation with every rounding mode and its type field
    for (int rm = 0; rm < 8; rm++) begin
      for (int f5 = 0; f5 < 32; f5++) begin
        for (int sel = 0; sel < 4; sel++) begin
          words.push_back(enc_r({5'(f5), 2'b00}, 5'(sel), 5'd3, 3'(rm), 5'd4, OP_OP_FP));
          words.push_back(enc_r({5'(f5), 2'b01}, 5'(sel), 5'd3, 3'(rm), 5'd4, OP_OP_FP));
        end
      end
    end

    // System encodings and their near neighbours
    words.push_back(32'h0000_0073);
    words.push_back(32'h0010_0073);
    words.push_back(32'h1020_0073);
    words.push_back(32'h3020_0073);
    words.push_back(32'h1050_0073);
    words.push_back(32'h7b20_0073);
    words.push_back(32'h0020_0073);
    words.push_back(32'h0000_00f3);
    words.push_back(32'h0000_8073);
    words.push_back(32'h1200_0073);
    words.push_back(32'h12b5_0073);
    words.push_back(32'h12b5_00f3);
    words.push_back(32'h2200_0073);
    words.push_back(32'h0000_000f);
    words.push_back(32'h8330_000f);
    words.push_back(32'h0ff0_000f);
    words.push_back(32'h0000_100f);
    words.push_back(32'hfffff_0ff);
    words.push_back(32'h0000_0000);
    words.push_back(32'hffff_ffff);
  endtask

  // Random words, half of them steered to a major opcode the decoder knows
  function automatic logic [31:0] random_word();
    logic [6:0] ops[21] = '{
        OP_LOAD,
        OP_LOAD_FP,
        OP_MISC_MEM,
        OP_OP_IMM,
        OP_AUIPC,
        OP_OP_IMM_32,
        OP_STORE,
        OP_STORE_FP,
        OP_AMO,
        OP_OP,
        OP_LUI,
        OP_OP_32,
        OP_MADD,
        OP_MSUB,
        OP_NMSUB,
        OP_NMADD,
        OP_OP_FP,
        OP_BRANCH,
        OP_JALR,
        OP_JAL,
        OP_SYSTEM
    };
    logic [31:0] w;
    w = $urandom;
    w[1:0] = 2'b11;
    case ($urandom_range(
        3
    ))
      0: ;
      1: w[6:0] = ops[$urandom_range(20)];
      2: begin
        w[6:0] = ops[$urandom_range(20)];
        w[31:25] = $urandom_range(1) ? 7'b0000000 :
            7'(($urandom_range(31) << 2) | $urandom_range(1));
      end
      default: begin
        w[6:0]   = ops[$urandom_range(20)];
        w[24:20] = 5'($urandom_range(3));
        w[31:25] = 7'(($urandom_range(31) << 2) | $urandom_range(1));
      end
    endcase
    return w;
  endfunction

  // Mixed bundles: exits with right and wrong targets, fetch faults, redirects
  task automatic send_mixed(int bundles);
    inst_t lanes[DEC_WIDTH];
    pc_t pc;
    int count;
    int exit_lane;
    int fault_lane;
    bit mismatch;
    pc = random_pc();
    for (int n = 0; n < bundles; n++) begin
      count = $urandom_range(DEC_WIDTH, 1);
      exit_lane = ($urandom_range(2) != 0) ? $urandom_range(count - 1) : -1;
      fault_lane = ($urandom_range(9) == 0) ? $urandom_range(count - 1) : -1;
      mismatch = 0;
      for (int lane = 0; lane < DEC_WIDTH; lane++) begin
        lanes[lane] = '0;
        if (lane >= count) continue;
        if (lane == exit_lane) begin
          ref_dec_t d;
          logic [31:0] w;
          logic rvc;
          logic [15:0] h;
          // A control transfer: branch, jal, jalr or their compressed forms
          do begin
            rvc = $urandom_range(1);
            if (rvc) begin
              h = $urandom;
              case ($urandom_range(
                  3
              ))
                0: h = {3'b101, h[12:2], 2'b01};
                1: h = {3'b110, h[12:2], 2'b01};
                2: h = {3'b111, h[12:2], 2'b01};
                default: h = {3'b100, 1'($urandom_range(1)), h[11:7], 5'd0, 2'b10};
              endcase
              w = {16'd0, h};
            end else begin
              w = $urandom;
              case ($urandom_range(
                  3
              ))
                0, 1: w[6:0] = OP_BRANCH;
                2: w[6:0] = OP_JAL;
                default: begin
                  w[6:0]   = OP_JALR;
                  w[14:12] = 3'b000;
                end
              endcase
              if ($urandom_range(3) == 0) w[11:7] = ($urandom_range(1)) ? 5'd1 : 5'd5;
            end
            d = decode(w, rvc);
          end while (!(d.cls inside {UOP_BRANCH, UOP_JAL, UOP_JALR}));
          lanes[lane] = make_lane(w, rvc, pc);
          lanes[lane].is_exit = 1'b1;
          if (d.cls inside {UOP_BRANCH, UOP_JAL}) begin
            lanes[lane].pred_next = pc + d.imm[PC_W-1:0];
            if ($urandom_range(2) == 0) begin
              lanes[lane].pred_next = lanes[lane].pred_next ^ (pc_t'(1) << ($urandom_range(38, 1)));
              mismatch = 1;
            end
          end else begin
            lanes[lane].pred_next = random_pc();
          end
        end else if ($urandom_range(1)) begin
          logic [15:0] h;
          h = $urandom;
          if (h[1:0] == 2'b11) h[1:0] = 2'($urandom_range(2));
          lanes[lane] = make_lane({16'd0, h}, 1'b1, pc);
        end else begin
          lanes[lane] = make_lane(random_word(), 1'b0, pc);
        end
        if (lane == fault_lane) begin
          lanes[lane].exc.valid = 1'b1;
          lanes[lane].exc.cause = $urandom_range(1) ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS;
          lanes[lane].exc.upper = !lanes[lane].rvc && $urandom_range(1);
          if (!lanes[lane].rvc) lanes[lane].raw = $urandom;
          faults_sent++;
        end
        pc = lanes[lane].pred_next;
      end
      send(lanes, count);

      // A faulted bundle stops decode until the back end redirects
      if (fault_lane >= 0 && (exit_lane < 0 || !mismatch || fault_lane <= exit_lane)) begin
        inst_t more[DEC_WIDTH];
        for (int lane = 0; lane < DEC_WIDTH; lane++) more[lane] = make_lane(32'h0000_0013, 0, pc);
        for (int lane = 0; lane < DEC_WIDTH; lane++) inst[lane] = more[lane];
        inst_valid = '1;
        wait_cycles($urandom_range(6, 1));
        idle_inputs();
        wait_cycles($urandom_range(4));
        send_be_redirect(pc);
        pc = random_pc();
      end else if (mismatch) begin
        // Decode raises its redirect, the aligner then restarts from the target
        wait_cycles(REDIRECT_WINDOW + 1);
        pc = random_pc();
      end else if ($urandom_range(39) == 0) begin
        wait_cycles($urandom_range(3));
        send_be_redirect(pc);
        pc = random_pc();
      end
      if ($urandom_range(199) == 0) begin
        wait_empty();
        sv39 = $urandom_range(1);
      end
    end
  endtask

  // Flush of a held bundle by a back-end redirect
  task automatic flush_held();
    inst_t lanes[DEC_WIDTH];
    pc_t pc;
    int saved;
    saved = ready_pct;
    wait_empty();
    ready_pct = 0;
    pc = random_pc();
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      lanes[lane] = make_lane(32'h0010_0093 + (lane << 7), 0, pc);
      pc = lanes[lane].pred_next;
    end
    send(lanes, DEC_WIDTH);
    wait_cycles(3);
    if (uop_valid != '1) fail("flush", $sformatf("bundle not held, valid %b", uop_valid));
    send_be_redirect(pc);
    ready_pct = 100;
    wait_cycles(1);
    if (uop_valid != '0)
      fail("flush", $sformatf("bundle survived a back-end redirect, valid %b", uop_valid));
    wait_cycles(3);
    ready_pct = saved;
  endtask

  // A non-canonical restart target delivers one faulting micro-op in lane 0
  task automatic bad_restart(logic [4:0] cause, logic [XLEN-1:0] bad_pc);
    int seen;
    wait_empty();
    be_redirect        = '0;
    be_redirect.valid  = 1'b1;
    be_redirect.src    = SRC_BE;
    be_redirect.target = bad_pc;
    restart            = '0;
    restart.valid      = 1'b1;
    restart.bad        = 1'b1;
    restart.bad_pc     = bad_pc;
    restart.bad_cause  = cause;
    @(posedge clk);
    #1;
    be_redirect = '0;
    restart     = '0;
    seen        = 0;
    begin
      bundle_t b;
      b.valid = 8'h01;
      b.phase = phase;
      for (int lane = 0; lane < DEC_WIDTH; lane++) begin
        b.uop[lane]   = '0;
        b.check[lane] = CHECK_BAD_TARGET;
        b.name[lane]  = $sformatf("bad restart target %h", bad_pc);
        b.kind[lane]  = "bad restart";
      end
      b.uop[0].pc  = bad_pc;
      b.uop[0].cls = UOP_ILLEGAL;
      b.uop[0].exc = exc_t'{valid: 1'b1, cause: cause, upper: 1'b0};
      exp_bundles.push_back(b);
    end
    repeat (12) begin
      @(posedge clk);
      if (uop_valid != '0 && uop_ready) begin
        seen++;
      end
    end
    #1;
    if (seen != 1)
      fail("bad restart", $sformatf("%0d micro-ops for a bad restart, expected 1", seen));
    send_be_redirect(random_pc());
  endtask

  initial begin
    logic [31:0] words[$];
    logic rvc_flags[$];
    rst_n = 1'b0;
    be_redirect = '0;
    restart = '0;
    sv39 = 1'b0;
    ready_pct = 100;
    drain = 0;
    uop_ready = 1'b0;
    idle_inputs();
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    // Directed list per class
    phase = 0;
    directed_list(words);
    foreach (words[i]) rvc_flags.push_back(1'b0);
    ready_pct = 100;
    send_stream(words, rvc_flags, 1);
    wait_empty();
    sv39 = 1'b1;
    ready_pct = 60;
    send_stream(words, rvc_flags, 0);
    wait_empty();

    // Every compressed halfword
    phase = 1;
    sv39 = 1'b0;
    ready_pct = 80;
    words.delete();
    rvc_flags.delete();
    for (int h = 0; h < 65536; h++) begin
      if (h[1:0] == 2'b11) continue;
      words.push_back(32'(h));
      rvc_flags.push_back(1'b1);
    end
    send_stream(words, rvc_flags, 1);
    wait_empty();

    // Random 32-bit words
    phase = 2;
    sv39  = 1'b1;
    words.delete();
    rvc_flags.delete();
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      words.push_back(random_word());
      rvc_flags.push_back(1'b0);
    end
    ready_pct = 90;
    send_stream(words, rvc_flags, 0);
    wait_empty();

    // Mixed bundles with exits, faults and redirects
    phase = 3;
    ready_pct = 50;
    send_mixed(MIXED_BUNDLES);
    wait_empty();

    // Held bundle flushed by the back end
    phase = 4;
    repeat (4) flush_held();

    // Non-canonical restarts
    phase = 5;
    ready_pct = 100;
    bad_restart(CAUSE_FETCH_PAGE, 64'h0000_0040_0000_0000);
    bad_restart(CAUSE_FETCH_ACCESS, 64'hffff_ff80_0000_1000);

    drain = 1;
    wait_empty();
    wait_cycles(5);

    // Summary
    foreach (err_by_key[key]) $display("mismatches %6d  %s", err_by_key[key], key);
    $display("lanes checked: directed %0d, compressed %0d, random %0d, mixed %0d",
             lanes_checked[0], lanes_checked[1], lanes_checked[2], lanes_checked[3]);
    $display("decode redirects %0d, fetch faults %0d, stalled cycles %0d, bundles %0d",
             dec_redirects_seen, faults_sent, stalls_seen, accepted_bundles);
    if (lanes_checked[0] < MIN_DIRECTED) fail("count", "too few directed lanes checked");
    if (lanes_checked[1] != HALFWORDS)
      fail("count", $sformatf(
           "%0d compressed lanes checked, expected %0d", lanes_checked[1], HALFWORDS));
    if (lanes_checked[2] < MIN_RANDOM) fail("count", "too few random lanes checked");
    if (dec_redirects_seen < MIN_DEC_REDIRECTS) fail("count", "too few decode redirects");
    if (faults_sent < MIN_FAULTS) fail("count", "too few fetch faults");
    if (stalls_seen < MIN_STALLS) fail("count", "too few stalled cycles");
    if (errors != 0) $error("tb_lk_dec: %0d errors", errors);
    else $display("tb_lk_dec: passed");
    $finish;
  end

endmodule
