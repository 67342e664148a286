// One decode lane: compressed expansion, RV64GC field decode and direct target check
module lk_dec_lane
  import lk_pkg::*;
(
    input  inst_t i_inst,
    input  logic  i_sv39,
    output uop_t  o_uop,
    output logic  o_mismatch
);

  localparam logic [6:0] OP_LOAD = 7'b0000011;
  localparam logic [6:0] OP_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OP_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OP_IMM = 7'b0010011;
  localparam logic [6:0] OP_AUIPC = 7'b0010111;
  localparam logic [6:0] OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OP_STORE = 7'b0100011;
  localparam logic [6:0] OP_STORE_FP = 7'b0100111;
  localparam logic [6:0] OP_AMO = 7'b0101111;
  localparam logic [6:0] OP_OP = 7'b0110011;
  localparam logic [6:0] OP_LUI = 7'b0110111;
  localparam logic [6:0] OP_OP_32 = 7'b0111011;
  localparam logic [6:0] OP_MADD = 7'b1000011;
  localparam logic [6:0] OP_MSUB = 7'b1000111;
  localparam logic [6:0] OP_NMSUB = 7'b1001011;
  localparam logic [6:0] OP_NMADD = 7'b1001111;
  localparam logic [6:0] OP_FP = 7'b1010011;
  localparam logic [6:0] OP_BRANCH = 7'b1100011;
  localparam logic [6:0] OP_JALR = 7'b1100111;
  localparam logic [6:0] OP_JAL = 7'b1101111;
  localparam logic [6:0] OP_SYSTEM = 7'b1110011;

  localparam logic [31:0] INST_ECALL = 32'h0000_0073;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INST_SRET = 32'h1020_0073;
  localparam logic [31:0] INST_MRET = 32'h3020_0073;
  localparam logic [31:0] INST_WFI = 32'h1050_0073;

  localparam logic [6:0] F7_BASE = 7'b0000000;
  localparam logic [6:0] F7_ALT = 7'b0100000;
  localparam logic [6:0] F7_MULDIV = 7'b0000001;
  localparam logic [6:0] F7_SFENCE = 7'b0001001;

  typedef enum logic [2:0] {
    IMM_NONE,
    IMM_I,
    IMM_S,
    IMM_B,
    IMM_U,
    IMM_J,
    IMM_CSR
  } imm_sel_e;

  // Expansion
  logic [31:0] expanded;
  logic        rvc_illegal;
  logic [31:0] inst;

  lk_dec_rvc u_rvc (
      .i_half   (i_inst.raw[15:0]),
      .o_inst   (expanded),
      .o_illegal(rvc_illegal)
  );

  assign inst = i_inst.rvc ? expanded : i_inst.raw;

  // Fields
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] rs2;
  logic [4:0] funct5;
  logic [1:0] fmt;
  logic       rm_ok;
  logic       fmt_ok;

  assign opcode = inst[6:0];
  assign funct3 = inst[14:12];
  assign funct7 = inst[31:25];
  assign rd     = inst[11:7];
  assign rs1    = inst[19:15];
  assign rs2    = inst[24:20];
  assign funct5 = inst[31:27];
  assign fmt    = inst[26:25];
  assign rm_ok  = (funct3 != 3'b101) && (funct3 != 3'b110);
  assign fmt_ok = (fmt == 2'b00) || (fmt == 2'b01);

  // Immediates
  logic [XLEN-1:0] imm_i;
  logic [XLEN-1:0] imm_s;
  logic [XLEN-1:0] imm_b;
  logic [XLEN-1:0] imm_u;
  logic [XLEN-1:0] imm_j;
  logic [XLEN-1:0] imm_csr;

  assign imm_i   = {{52{inst[31]}}, inst[31:20]};
  assign imm_s   = {{52{inst[31]}}, inst[31:25], inst[11:7]};
  assign imm_b   = {{51{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
  assign imm_u   = {{32{inst[31]}}, inst[31:12], 12'd0};
  assign imm_j   = {{43{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
  assign imm_csr = {32'd0, inst[31:20], 15'd0, funct3[2] ? rs1 : 5'd0};

  // Opcode decode
  uop_class_e cls;
  logic       legal;
  imm_sel_e   imm_sel;
  logic       rd_valid;
  logic       rs1_valid;
  logic       rs2_valid;
  logic       rs3_valid;
  logic       rd_fp;
  logic       rs1_fp;
  logic       rs2_fp;

  always_comb begin
    cls       = UOP_ILLEGAL;
    legal     = 1'b0;
    imm_sel   = IMM_NONE;
    rd_valid  = 1'b0;
    rs1_valid = 1'b0;
    rs2_valid = 1'b0;
    rs3_valid = 1'b0;
    rd_fp     = 1'b0;
    rs1_fp    = 1'b0;
    rs2_fp    = 1'b0;

    unique case (opcode)
      OP_LUI, OP_AUIPC: begin
        cls      = (opcode == OP_LUI) ? UOP_LUI : UOP_AUIPC;
        legal    = 1'b1;
        imm_sel  = IMM_U;
        rd_valid = 1'b1;
      end

      OP_JAL: begin
        cls      = UOP_JAL;
        legal    = 1'b1;
        imm_sel  = IMM_J;
        rd_valid = 1'b1;
      end

      OP_JALR: begin
        cls       = UOP_JALR;
        legal     = (funct3 == 3'b000);
        imm_sel   = IMM_I;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
      end

      OP_BRANCH: begin
        cls       = UOP_BRANCH;
        legal     = (funct3 != 3'b010) && (funct3 != 3'b011);
        imm_sel   = IMM_B;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
      end

      OP_LOAD: begin
        cls       = UOP_LOAD;
        legal     = (funct3 != 3'b111);
        imm_sel   = IMM_I;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
      end

      OP_STORE: begin
        cls       = UOP_STORE;
        legal     = !funct3[2];
        imm_sel   = IMM_S;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
      end

      OP_IMM: begin
        cls       = UOP_ALU;
        imm_sel   = IMM_I;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        unique case (funct3)
          3'b001:  legal = (inst[31:26] == 6'b000000);
          3'b101:  legal = (inst[31:26] == 6'b000000) || (inst[31:26] == 6'b010000);
          default: legal = 1'b1;
        endcase
      end

      OP_IMM_32: begin
        cls       = UOP_ALUW;
        imm_sel   = IMM_I;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        unique case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = (funct7 == F7_BASE);
          3'b101:  legal = (funct7 == F7_BASE) || (funct7 == F7_ALT);
          default: legal = 1'b0;
        endcase
      end

      OP_OP: begin
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        if (funct7 == F7_MULDIV) begin
          cls   = funct3[2] ? UOP_DIV : UOP_MUL;
          legal = 1'b1;
        end else begin
          cls = UOP_ALU;
          legal = (funct7 == F7_BASE) ||
                  (funct7 == F7_ALT && (funct3 == 3'b000 || funct3 == 3'b101));
        end
      end

      OP_OP_32: begin
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        if (funct7 == F7_MULDIV) begin
          cls   = funct3[2] ? UOP_DIV : UOP_MUL;
          legal = funct3[2] || (funct3 == 3'b000);
        end else begin
          cls = UOP_ALUW;
          legal = (funct7 == F7_BASE && (funct3 == 3'b000 || funct3 == 3'b001 ||
                                         funct3 == 3'b101)) ||
                  (funct7 == F7_ALT && (funct3 == 3'b000 || funct3 == 3'b101));
        end
      end

      OP_MISC_MEM: begin
        cls     = funct3[0] ? UOP_FENCE_I : UOP_FENCE;
        legal   = (funct3[2:1] == 2'b00);
        imm_sel = IMM_I;
      end

      OP_AMO: begin
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        unique case (funct5)
          5'b00010: begin
            cls       = UOP_LR;
            legal     = (rs2 == 5'd0);
            rs2_valid = 1'b0;
          end
          5'b00011: begin
            cls   = UOP_SC;
            legal = 1'b1;
          end
          5'b00000, 5'b00001, 5'b00100, 5'b01000, 5'b01100, 5'b10000, 5'b10100, 5'b11000,
          5'b11100: begin
            cls   = UOP_AMO;
            legal = 1'b1;
          end
          default: legal = 1'b0;
        endcase
        legal = legal && (funct3 == 3'b010 || funct3 == 3'b011);
      end

      OP_SYSTEM: begin
        if (funct3 == 3'b000) begin
          imm_sel = IMM_I;
          legal   = 1'b1;
          if (inst == INST_ECALL) begin
            cls = UOP_ECALL;
          end else if (inst == INST_EBREAK) begin
            cls = UOP_EBREAK;
          end else if (inst == INST_SRET || inst == INST_MRET) begin
            cls = UOP_XRET;
          end else if (inst == INST_WFI) begin
            cls = UOP_WFI;
          end else if (funct7 == F7_SFENCE && rd == 5'd0) begin
            cls       = UOP_SFENCE;
            imm_sel   = IMM_NONE;
            rs1_valid = 1'b1;
            rs2_valid = 1'b1;
          end else begin
            legal = 1'b0;
          end
        end else begin
          cls       = UOP_CSR;
          legal     = (funct3 != 3'b100);
          imm_sel   = IMM_CSR;
          rd_valid  = 1'b1;
          rs1_valid = !funct3[2];
        end
      end

      OP_LOAD_FP: begin
        cls       = UOP_FLOAD;
        legal     = (funct3 == 3'b010) || (funct3 == 3'b011);
        imm_sel   = IMM_I;
        rd_valid  = 1'b1;
        rd_fp     = 1'b1;
        rs1_valid = 1'b1;
      end

      OP_STORE_FP: begin
        cls       = UOP_FSTORE;
        legal     = (funct3 == 3'b010) || (funct3 == 3'b011);
        imm_sel   = IMM_S;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        rs2_fp    = 1'b1;
      end

      OP_MADD, OP_MSUB, OP_NMSUB, OP_NMADD: begin
        cls       = UOP_FMA;
        legal     = fmt_ok && rm_ok;
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        rs3_valid = 1'b1;
        rd_fp     = 1'b1;
        rs1_fp    = 1'b1;
        rs2_fp    = 1'b1;
      end

      OP_FP: begin
        rd_valid  = 1'b1;
        rs1_valid = 1'b1;
        rd_fp     = 1'b1;
        rs1_fp    = 1'b1;
        unique case (funct5)
          // fadd, fsub, fmul
          5'b00000, 5'b00001, 5'b00010: begin
            cls       = UOP_FPU;
            legal     = rm_ok;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          // fdiv
          5'b00011: begin
            cls       = UOP_FDIVSQRT;
            legal     = rm_ok;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          // fsqrt
          5'b01011: begin
            cls   = UOP_FDIVSQRT;
            legal = rm_ok && (rs2 == 5'd0);
          end
          // fsgnj, fsgnjn, fsgnjx
          5'b00100: begin
            cls       = UOP_FPU;
            legal     = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          // fmin, fmax
          5'b00101: begin
            cls       = UOP_FPU;
            legal     = (funct3 == 3'b000) || (funct3 == 3'b001);
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          // fcvt.s.d, fcvt.d.s
          5'b01000: begin
            cls   = UOP_FCVT;
            legal = rm_ok && ((fmt == 2'b00 && rs2 == 5'd1) || (fmt == 2'b01 && rs2 == 5'd0));
          end
          // feq, flt, fle
          5'b10100: begin
            cls       = UOP_FPU;
            legal     = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            rd_fp     = 1'b0;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
          end
          // fmv.x.w, fmv.x.d, fclass
          5'b11100: begin
            cls   = (funct3 == 3'b000) ? UOP_FMV : UOP_FPU;
            legal = (rs2 == 5'd0) && (funct3 == 3'b000 || funct3 == 3'b001);
            rd_fp = 1'b0;
          end
          // fcvt to integer
          5'b11000: begin
            cls   = UOP_FCVT;
            legal = rm_ok && (rs2[4:2] == 3'b000);
            rd_fp = 1'b0;
          end
          // fcvt from integer
          5'b11010: begin
            cls    = UOP_FCVT;
            legal  = rm_ok && (rs2[4:2] == 3'b000);
            rs1_fp = 1'b0;
          end
          // fmv.w.x, fmv.d.x
          5'b11110: begin
            cls    = UOP_FMV;
            legal  = (rs2 == 5'd0) && (funct3 == 3'b000);
            rs1_fp = 1'b0;
          end
          default: legal = 1'b0;
        endcase
        legal = legal && fmt_ok;
      end

      default: legal = 1'b0;
    endcase

    // A 32-bit encoding must end in 11
    if (!i_inst.rvc && inst[1:0] != 2'b11) legal = 1'b0;
    if (i_inst.rvc && rvc_illegal) legal = 1'b0;
  end

  // Micro-op
  logic [XLEN-1:0] imm;
  exc_t            exc;

  always_comb begin
    unique case (imm_sel)
      IMM_I:   imm = imm_i;
      IMM_S:   imm = imm_s;
      IMM_B:   imm = imm_b;
      IMM_U:   imm = imm_u;
      IMM_J:   imm = imm_j;
      IMM_CSR: imm = imm_csr;
      default: imm = '0;
    endcase

    exc = '0;
    if (i_inst.exc.valid) begin
      exc = i_inst.exc;
    end else if (!legal) begin
      exc.valid = 1'b1;
      exc.cause = CAUSE_ILLEGAL;
    end
  end

  function automatic logic [XLEN-1:0] extend_pc(pc_t pc, logic sv39);
    return {{(XLEN - PC_W) {sv39 & pc[PC_W-1]}}, pc};
  endfunction

  always_comb begin
    o_uop           = '0;
    o_uop.pc        = extend_pc(i_inst.pc, i_sv39);
    o_uop.pred_next = extend_pc(i_inst.pred_next, i_sv39);
    o_uop.ftq       = i_inst.ftq;
    o_uop.slot      = i_inst.slot;
    o_uop.rvc       = i_inst.rvc;
    o_uop.raw       = i_inst.rvc ? {16'd0, i_inst.raw[15:0]} : i_inst.raw;
    o_uop.inst      = inst;
    o_uop.cls       = exc.valid ? UOP_ILLEGAL : cls;
    o_uop.funct3    = funct3;
    o_uop.funct7    = funct7;
    o_uop.rd        = rd;
    o_uop.rs1       = rs1;
    o_uop.rs2       = rs2;
    o_uop.rs3       = funct5;
    o_uop.rd_valid  = rd_valid && !exc.valid;
    o_uop.rs1_valid = rs1_valid && !exc.valid;
    o_uop.rs2_valid = rs2_valid && !exc.valid;
    o_uop.rs3_valid = rs3_valid && !exc.valid;
    o_uop.rd_fp     = rd_fp;
    o_uop.rs1_fp    = rs1_fp;
    o_uop.rs2_fp    = rs2_fp;
    o_uop.imm       = imm;
    o_uop.exc       = exc;
  end

  // Direct target check at the block exit
  //
  // The compare does not wait for the carry chain: pc + imm equals pred_next exactly when the
  // carries implied at every bit agree with the carries each lower bit would produce.
  logic direct;
  pc_t offset;
  pc_t implied_carry;
  logic [PC_W-2:0] carry_out;
  pc_t produced_carry;
  logic target_equal;

  assign direct = (cls == UOP_BRANCH || cls == UOP_JAL) && !exc.valid;
  assign offset = imm[PC_W-1:0];
  assign implied_carry = i_inst.pc ^ offset ^ i_inst.pred_next;
  assign carry_out = (i_inst.pc[PC_W-2:0] & offset[PC_W-2:0]) |
                     ((i_inst.pc[PC_W-2:0] ^ offset[PC_W-2:0]) & ~i_inst.pred_next[PC_W-2:0]);
  assign produced_carry = {carry_out, 1'b0};
  assign target_equal = (implied_carry == produced_carry);
  assign o_mismatch = i_inst.is_exit && direct && !target_equal;

`ifndef SYNTHESIS
  // The carry-free compare agrees with the adder
  pc_t sum;
  assign sum = i_inst.pc + offset;

  always_comb begin
    assert final ($isunknown(
        {i_inst.pc, offset, i_inst.pred_next}
    ) || (target_equal == (sum == i_inst.pred_next)))
    else $error("target compare disagrees with pc + imm");
  end
`endif

endmodule
