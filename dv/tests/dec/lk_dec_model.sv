// Reference decode of RV64GC encodings, written from the instruction set manuals
package lk_dec_model_pkg;
  import lk_pkg::*;

  typedef struct {
    bit         legal;
    bit [31:0]  inst;
    uop_class_e cls;
    bit         rd_valid;
    bit         rs1_valid;
    bit         rs2_valid;
    bit         rs3_valid;
    bit         rd_fp;
    bit         rs1_fp;
    bit         rs2_fp;
    bit [63:0]  imm;
    string      name;
  } ref_dec_t;

  // Major opcodes
  localparam bit [6:0] OP_LOAD = 7'b0000011;
  localparam bit [6:0] OP_LOAD_FP = 7'b0000111;
  localparam bit [6:0] OP_MISC_MEM = 7'b0001111;
  localparam bit [6:0] OP_OP_IMM = 7'b0010011;
  localparam bit [6:0] OP_AUIPC = 7'b0010111;
  localparam bit [6:0] OP_OP_IMM_32 = 7'b0011011;
  localparam bit [6:0] OP_STORE = 7'b0100011;
  localparam bit [6:0] OP_STORE_FP = 7'b0100111;
  localparam bit [6:0] OP_AMO = 7'b0101111;
  localparam bit [6:0] OP_OP = 7'b0110011;
  localparam bit [6:0] OP_LUI = 7'b0110111;
  localparam bit [6:0] OP_OP_32 = 7'b0111011;
  localparam bit [6:0] OP_MADD = 7'b1000011;
  localparam bit [6:0] OP_MSUB = 7'b1000111;
  localparam bit [6:0] OP_NMSUB = 7'b1001011;
  localparam bit [6:0] OP_NMADD = 7'b1001111;
  localparam bit [6:0] OP_OP_FP = 7'b1010011;
  localparam bit [6:0] OP_BRANCH = 7'b1100011;
  localparam bit [6:0] OP_JALR = 7'b1100111;
  localparam bit [6:0] OP_JAL = 7'b1101111;
  localparam bit [6:0] OP_SYSTEM = 7'b1110011;

  // Immediates of the base formats
  function automatic bit [63:0] imm_i(bit [31:0] w);
    return {{52{w[31]}}, w[31:20]};
  endfunction

  function automatic bit [63:0] imm_s(bit [31:0] w);
    return {{52{w[31]}}, w[31:25], w[11:7]};
  endfunction

  function automatic bit [63:0] imm_b(bit [31:0] w);
    return {{51{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
  endfunction

  function automatic bit [63:0] imm_u(bit [31:0] w);
    return {{32{w[31]}}, w[31:12], 12'b0};
  endfunction

  function automatic bit [63:0] imm_j(bit [31:0] w);
    return {{43{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};
  endfunction

  // Encoders of the base formats
  function automatic bit [31:0] enc_r(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                      bit [4:0] rd, bit [6:0] op);
    return {f7, rs2, rs1, f3, rd, op};
  endfunction

  function automatic bit [31:0] enc_i(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                      bit [6:0] op);
    return {imm, rs1, f3, rd, op};
  endfunction

  function automatic bit [31:0] enc_s(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                      bit [6:0] op);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], op};
  endfunction

  function automatic bit [31:0] enc_b(bit [12:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                      bit [6:0] op);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], op};
  endfunction

  function automatic bit [31:0] enc_u(bit [19:0] imm, bit [4:0] rd, bit [6:0] op);
    return {imm, rd, op};
  endfunction

  function automatic bit [31:0] enc_j(bit [20:0] imm, bit [4:0] rd, bit [6:0] op);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, op};
  endfunction

  function automatic bit rm_ok(bit [2:0] rm);
    return !(rm inside {3'b101, 3'b110});
  endfunction

  function automatic void set_regs(ref ref_dec_t d, input bit rd, input bit rs1, input bit rs2,
                                   input bit rd_fp, input bit rs1_fp, input bit rs2_fp);
    d.rd_valid  = rd;
    d.rs1_valid = rs1;
    d.rs2_valid = rs2;
    d.rd_fp     = rd_fp;
    d.rs1_fp    = rs1_fp;
    d.rs2_fp    = rs2_fp;
  endfunction

  // Decode of one 32-bit encoding
  function automatic ref_dec_t decode32(bit [31:0] w);
    ref_dec_t d;
    bit [6:0] op = w[6:0];
    bit [2:0] f3 = w[14:12];
    bit [6:0] f7 = w[31:25];
    bit [4:0] f5 = w[31:27];
    bit [4:0] rs2 = w[24:20];
    bit [4:0] rs1 = w[19:15];
    bit [4:0] rd = w[11:7];
    bit [1:0] fmt = w[26:25];
    string p;

    d = '{legal: 1'b1, inst: w, cls: UOP_ILLEGAL, imm: 64'd0, name: "?", default: 1'b0};

    case (op)
      OP_LUI: begin
        d.cls = UOP_LUI;
        d.imm = imm_u(w);
        d.rd_valid = 1;
        d.name = "lui";
      end
      OP_AUIPC: begin
        d.cls = UOP_AUIPC;
        d.imm = imm_u(w);
        d.rd_valid = 1;
        d.name = "auipc";
      end
      OP_JAL: begin
        d.cls = UOP_JAL;
        d.imm = imm_j(w);
        d.rd_valid = 1;
        d.name = "jal";
      end
      OP_JALR: begin
        d.legal = (f3 == 3'b000);
        d.cls   = UOP_JALR;
        d.imm   = imm_i(w);
        set_regs(d, 1, 1, 0, 0, 0, 0);
        d.name = "jalr";
      end
      OP_BRANCH: begin
        d.legal = !(f3 inside {3'b010, 3'b011});
        d.cls   = UOP_BRANCH;
        d.imm   = imm_b(w);
        set_regs(d, 0, 1, 1, 0, 0, 0);
        d.name = "branch";
      end
      OP_LOAD: begin
        d.legal = (f3 != 3'b111);
        d.cls   = UOP_LOAD;
        d.imm   = imm_i(w);
        set_regs(d, 1, 1, 0, 0, 0, 0);
        d.name = "load";
      end
      OP_STORE: begin
        d.legal = (f3[2] == 1'b0);
        d.cls   = UOP_STORE;
        d.imm   = imm_s(w);
        set_regs(d, 0, 1, 1, 0, 0, 0);
        d.name = "store";
      end
      OP_OP_IMM: begin
        d.cls = UOP_ALU;
        d.imm = imm_i(w);
        set_regs(d, 1, 1, 0, 0, 0, 0);
        d.name = "op-imm";
        if (f3 == 3'b001) d.legal = (w[31:26] == 6'b000000);
        if (f3 == 3'b101) d.legal = (w[31:26] inside {6'b000000, 6'b010000});
      end
      OP_OP_IMM_32: begin
        d.cls = UOP_ALUW;
        d.imm = imm_i(w);
        set_regs(d, 1, 1, 0, 0, 0, 0);
        d.name = "op-imm-32";
        case (f3)
          3'b000:  d.legal = 1;
          3'b001:  d.legal = (f7 == 7'b0000000);
          3'b101:  d.legal = (f7 inside {7'b0000000, 7'b0100000});
          default: d.legal = 0;
        endcase
      end
      OP_OP: begin
        set_regs(d, 1, 1, 1, 0, 0, 0);
        d.name = "op";
        case (f7)
          7'b0000000: d.cls = UOP_ALU;
          7'b0100000: begin
            d.cls   = UOP_ALU;
            d.legal = (f3 inside {3'b000, 3'b101});
          end
          7'b0000001: begin
            d.cls  = f3[2] ? UOP_DIV : UOP_MUL;
            d.name = "op-m";
          end
          default: d.legal = 0;
        endcase
      end
      OP_OP_32: begin
        set_regs(d, 1, 1, 1, 0, 0, 0);
        d.name = "op-32";
        case (f7)
          7'b0000000: begin
            d.cls   = UOP_ALUW;
            d.legal = (f3 inside {3'b000, 3'b001, 3'b101});
          end
          7'b0100000: begin
            d.cls   = UOP_ALUW;
            d.legal = (f3 inside {3'b000, 3'b101});
          end
          7'b0000001: begin
            d.cls   = f3[2] ? UOP_DIV : UOP_MUL;
            d.legal = (f3 inside {3'b000, 3'b100, 3'b101, 3'b110, 3'b111});
            d.name  = "op-32-m";
          end
          default: d.legal = 0;
        endcase
      end
      OP_MISC_MEM: begin
        // Reserved fields of fence and fence.i are ignored, every fm acts as a plain fence
        d.imm = imm_i(w);
        case (f3)
          3'b000: begin
            d.cls  = UOP_FENCE;
            d.name = "fence";
          end
          3'b001: begin
            d.cls  = UOP_FENCE_I;
            d.name = "fence.i";
          end
          default: d.legal = 0;
        endcase
      end
      OP_SYSTEM: begin
        if (f3 == 3'b000) begin
          d.imm = imm_i(w);
          if (w == 32'h0000_0073) begin
            d.cls  = UOP_ECALL;
            d.name = "ecall";
          end else if (w == 32'h0010_0073) begin
            d.cls  = UOP_EBREAK;
            d.name = "ebreak";
          end else if (w == 32'h1020_0073) begin
            d.cls  = UOP_XRET;
            d.name = "sret";
          end else if (w == 32'h3020_0073) begin
            d.cls  = UOP_XRET;
            d.name = "mret";
          end else if (w == 32'h1050_0073) begin
            d.cls  = UOP_WFI;
            d.name = "wfi";
          end else if (f7 == 7'b0001001 && rd == 5'd0) begin
            d.cls  = UOP_SFENCE;
            d.imm  = 64'd0;
            d.name = "sfence.vma";
            set_regs(d, 0, 1, 1, 0, 0, 0);
          end else begin
            d.legal = 0;
          end
        end else if (f3 == 3'b100) begin
          d.legal = 0;
        end else begin
          d.cls = UOP_CSR;
          d.imm = {32'd0, w[31:20], 15'd0, f3[2] ? rs1 : 5'd0};
          set_regs(d, 1, !f3[2], 0, 0, 0, 0);
          d.name = f3[2] ? "csr-imm" : "csr";
        end
      end
      OP_AMO: begin
        d.legal = (f3 inside {3'b010, 3'b011});
        set_regs(d, 1, 1, 1, 0, 0, 0);
        case (f5)
          5'b00010: begin
            d.cls = UOP_LR;
            d.rs2_valid = 0;
            d.name = "lr";
            if (rs2 != 5'd0) d.legal = 0;
          end
          5'b00011: begin
            d.cls  = UOP_SC;
            d.name = "sc";
          end
          5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000,
              5'b11100: begin
            d.cls  = UOP_AMO;
            d.name = "amo";
          end
          default: d.legal = 0;
        endcase
      end
      OP_LOAD_FP: begin
        d.legal = (f3 inside {3'b010, 3'b011});
        d.cls   = UOP_FLOAD;
        d.imm   = imm_i(w);
        set_regs(d, 1, 1, 0, 1, 0, 0);
        d.name = "fload";
      end
      OP_STORE_FP: begin
        d.legal = (f3 inside {3'b010, 3'b011});
        d.cls   = UOP_FSTORE;
        d.imm   = imm_s(w);
        set_regs(d, 0, 1, 1, 0, 0, 1);
        d.name = "fstore";
      end
      OP_MADD, OP_MSUB, OP_NMSUB, OP_NMADD: begin
        d.legal = (fmt inside {2'b00, 2'b01}) && rm_ok(f3);
        d.cls   = UOP_FMA;
        set_regs(d, 1, 1, 1, 1, 1, 1);
        d.rs3_valid = 1;
        d.name = "fma";
      end
      OP_OP_FP: begin
        p = (fmt == 2'b00) ? ".s" : ".d";
        if (!(fmt inside {2'b00, 2'b01})) d.legal = 0;
        case (f5)
          5'b00000, 5'b00001, 5'b00010: begin
            d.cls = UOP_FPU;
            set_regs(d, 1, 1, 1, 1, 1, 1);
            d.legal &= rm_ok(f3);
            d.name = {f5 == 5'b00000 ? "fadd" : f5 == 5'b00001 ? "fsub" : "fmul", p};
          end
          5'b00011: begin
            d.cls = UOP_FDIVSQRT;
            set_regs(d, 1, 1, 1, 1, 1, 1);
            d.legal &= rm_ok(f3);
            d.name = {"fdiv", p};
          end
          5'b01011: begin
            d.cls = UOP_FDIVSQRT;
            set_regs(d, 1, 1, 0, 1, 1, 0);
            d.legal &= rm_ok(f3) && (rs2 == 5'd0);
            d.name = {"fsqrt", p};
          end
          5'b00100: begin
            d.cls = UOP_FPU;
            set_regs(d, 1, 1, 1, 1, 1, 1);
            d.legal &= (f3 inside {3'b000, 3'b001, 3'b010});
            d.name = {"fsgnj", p};
          end
          5'b00101: begin
            d.cls = UOP_FPU;
            set_regs(d, 1, 1, 1, 1, 1, 1);
            d.legal &= (f3 inside {3'b000, 3'b001});
            d.name = {"fminmax", p};
          end
          5'b10100: begin
            d.cls = UOP_FPU;
            set_regs(d, 1, 1, 1, 0, 1, 1);
            d.legal &= (f3 inside {3'b000, 3'b001, 3'b010});
            d.name = {"fcmp", p};
          end
          5'b01000: begin
            // fcvt.s.d has fmt S and source D, fcvt.d.s the reverse
            d.cls = UOP_FCVT;
            set_regs(d, 1, 1, 0, 1, 1, 0);
            d.legal &= rm_ok(f3) && (rs2 == {4'd0, ~fmt[0]});
            d.name = {"fcvt.fp.fp", p};
          end
          5'b11000: begin
            d.cls = UOP_FCVT;
            set_regs(d, 1, 1, 0, 0, 1, 0);
            d.legal &= rm_ok(f3) && (rs2[4:2] == 3'd0);
            d.name = {"fcvt.int.fp", p};
          end
          5'b11010: begin
            d.cls = UOP_FCVT;
            set_regs(d, 1, 1, 0, 1, 0, 0);
            d.legal &= rm_ok(f3) && (rs2[4:2] == 3'd0);
            d.name = {"fcvt.fp.int", p};
          end
          5'b11100: begin
            d.legal &= (rs2 == 5'd0) && (f3 inside {3'b000, 3'b001});
            set_regs(d, 1, 1, 0, 0, 1, 0);
            d.cls  = f3[0] ? UOP_FPU : UOP_FMV;
            d.name = {f3[0] ? "fclass" : "fmv.x", p};
          end
          5'b11110: begin
            d.legal &= (rs2 == 5'd0) && (f3 == 3'b000);
            set_regs(d, 1, 1, 0, 1, 0, 0);
            d.cls  = UOP_FMV;
            d.name = {"fmv.f.x", p};
          end
          default: d.legal = 0;
        endcase
      end
      default: d.legal = 0;
    endcase

    if (!d.legal) begin
      d.cls = UOP_ILLEGAL;
      set_regs(d, 0, 0, 0, 0, 0, 0);
      d.rs3_valid = 0;
      d.name = "illegal";
    end
    return d;
  endfunction

  // Compressed expansion (RV64C), returns legal and the 32-bit instruction
  function automatic bit expand16(input bit [15:0] h, output bit [31:0] w, output string name);
    bit [ 4:0] rd = h[11:7];
    bit [ 4:0] rs2 = h[6:2];
    bit [ 4:0] rdp = {2'b01, h[4:2]};
    bit [ 4:0] rs1p = {2'b01, h[9:7]};
    bit [11:0] imm6 = {{7{h[12]}}, h[6:2]};
    bit [ 5:0] shamt = {h[12], h[6:2]};
    bit [11:0] off_d = {4'd0, h[6:5], h[12:10], 3'd0};
    bit [11:0] off_w = {5'd0, h[5], h[12:10], h[6], 2'd0};
    bit [11:0] off;
    bit [20:0] joff;
    bit [12:0] boff;

    w = 32'd0;
    name = "c.?";
    case ({
      h[1:0], h[15:13]
    })
      // Quadrant 0
      5'b00_000: begin
        off = {2'd0, h[10:7], h[12:11], h[5], h[6], 2'd0};
        w = enc_i(off, 5'd2, 3'b000, rdp, OP_OP_IMM);
        name = "c.addi4spn";
        return off != 12'd0;
      end
      5'b00_001: begin
        w = enc_i(off_d, rs1p, 3'b011, rdp, OP_LOAD_FP);
        name = "c.fld";
        return 1;
      end
      5'b00_010: begin
        w = enc_i(off_w, rs1p, 3'b010, rdp, OP_LOAD);
        name = "c.lw";
        return 1;
      end
      5'b00_011: begin
        w = enc_i(off_d, rs1p, 3'b011, rdp, OP_LOAD);
        name = "c.ld";
        return 1;
      end
      5'b00_101: begin
        w = enc_s(off_d, rdp, rs1p, 3'b011, OP_STORE_FP);
        name = "c.fsd";
        return 1;
      end
      5'b00_110: begin
        w = enc_s(off_w, rdp, rs1p, 3'b010, OP_STORE);
        name = "c.sw";
        return 1;
      end
      5'b00_111: begin
        w = enc_s(off_d, rdp, rs1p, 3'b011, OP_STORE);
        name = "c.sd";
        return 1;
      end

      // Quadrant 1
      5'b01_000: begin
        w = enc_i(imm6, rd, 3'b000, rd, OP_OP_IMM);
        name = "c.addi";
        return 1;
      end
      5'b01_001: begin
        w = enc_i(imm6, rd, 3'b000, rd, OP_OP_IMM_32);
        name = "c.addiw";
        return rd != 5'd0;
      end
      5'b01_010: begin
        w = enc_i(imm6, 5'd0, 3'b000, rd, OP_OP_IMM);
        name = "c.li";
        return 1;
      end
      5'b01_011: begin
        if (rd == 5'd2) begin
          off = {{3{h[12]}}, h[4:3], h[5], h[2], h[6], 4'd0};
          w = enc_i(off, 5'd2, 3'b000, 5'd2, OP_OP_IMM);
          name = "c.addi16sp";
          return off != 12'd0;
        end
        w = enc_u({{15{h[12]}}, h[6:2]}, rd, OP_LUI);
        name = "c.lui";
        return shamt != 6'd0;
      end
      5'b01_100: begin
        case (h[11:10])
          2'b00: begin
            w = enc_i({6'b000000, shamt}, rs1p, 3'b101, rs1p, OP_OP_IMM);
            name = "c.srli";
            return 1;
          end
          2'b01: begin
            w = enc_i({6'b010000, shamt}, rs1p, 3'b101, rs1p, OP_OP_IMM);
            name = "c.srai";
            return 1;
          end
          2'b10: begin
            w = enc_i(imm6, rs1p, 3'b111, rs1p, OP_OP_IMM);
            name = "c.andi";
            return 1;
          end
          default: begin
            case ({
              h[12], h[6:5]
            })
              3'b000: begin
                w = enc_r(7'b0100000, rdp, rs1p, 3'b000, rs1p, OP_OP);
                name = "c.sub";
              end
              3'b001: begin
                w = enc_r(7'b0000000, rdp, rs1p, 3'b100, rs1p, OP_OP);
                name = "c.xor";
              end
              3'b010: begin
                w = enc_r(7'b0000000, rdp, rs1p, 3'b110, rs1p, OP_OP);
                name = "c.or";
              end
              3'b011: begin
                w = enc_r(7'b0000000, rdp, rs1p, 3'b111, rs1p, OP_OP);
                name = "c.and";
              end
              3'b100: begin
                w = enc_r(7'b0100000, rdp, rs1p, 3'b000, rs1p, OP_OP_32);
                name = "c.subw";
              end
              3'b101: begin
                w = enc_r(7'b0000000, rdp, rs1p, 3'b000, rs1p, OP_OP_32);
                name = "c.addw";
              end
              default: return 0;
            endcase
            return 1;
          end
        endcase
      end
      5'b01_101: begin
        joff = {{10{h[12]}}, h[8], h[10:9], h[6], h[7], h[2], h[11], h[5:3], 1'b0};
        w = enc_j(joff, 5'd0, OP_JAL);
        name = "c.j";
        return 1;
      end
      5'b01_110, 5'b01_111: begin
        boff = {{5{h[12]}}, h[6:5], h[2], h[11:10], h[4:3], 1'b0};
        w = enc_b(boff, 5'd0, rs1p, {2'b00, h[13]}, OP_BRANCH);
        name = h[13] ? "c.bnez" : "c.beqz";
        return 1;
      end

      // Quadrant 2
      5'b10_000: begin
        w = enc_i({6'd0, shamt}, rd, 3'b001, rd, OP_OP_IMM);
        name = "c.slli";
        return 1;
      end
      5'b10_001: begin
        off = {3'd0, h[4:2], h[12], h[6:5], 3'd0};
        w = enc_i(off, 5'd2, 3'b011, rd, OP_LOAD_FP);
        name = "c.fldsp";
        return 1;
      end
      5'b10_010: begin
        off = {4'd0, h[3:2], h[12], h[6:4], 2'd0};
        w = enc_i(off, 5'd2, 3'b010, rd, OP_LOAD);
        name = "c.lwsp";
        return rd != 5'd0;
      end
      5'b10_011: begin
        off = {3'd0, h[4:2], h[12], h[6:5], 3'd0};
        w = enc_i(off, 5'd2, 3'b011, rd, OP_LOAD);
        name = "c.ldsp";
        return rd != 5'd0;
      end
      5'b10_100: begin
        if (!h[12]) begin
          if (rs2 == 5'd0) begin
            w = enc_i(12'd0, rd, 3'b000, 5'd0, OP_JALR);
            name = "c.jr";
            return rd != 5'd0;
          end
          w = enc_r(7'd0, rs2, 5'd0, 3'b000, rd, OP_OP);
          name = "c.mv";
          return 1;
        end
        if (rs2 == 5'd0 && rd == 5'd0) begin
          w = 32'h0010_0073;
          name = "c.ebreak";
          return 1;
        end
        if (rs2 == 5'd0) begin
          w = enc_i(12'd0, rd, 3'b000, 5'd1, OP_JALR);
          name = "c.jalr";
          return 1;
        end
        w = enc_r(7'd0, rs2, rd, 3'b000, rd, OP_OP);
        name = "c.add";
        return 1;
      end
      5'b10_101: begin
        off = {3'd0, h[9:7], h[12:10], 3'd0};
        w = enc_s(off, rs2, 5'd2, 3'b011, OP_STORE_FP);
        name = "c.fsdsp";
        return 1;
      end
      5'b10_110: begin
        off = {4'd0, h[8:7], h[12:9], 2'd0};
        w = enc_s(off, rs2, 5'd2, 3'b010, OP_STORE);
        name = "c.swsp";
        return 1;
      end
      5'b10_111: begin
        off = {3'd0, h[9:7], h[12:10], 3'd0};
        w = enc_s(off, rs2, 5'd2, 3'b011, OP_STORE);
        name = "c.sdsp";
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  // Decode of one instruction as the aligner hands it over
  function automatic ref_dec_t decode(bit [31:0] raw, bit rvc);
    ref_dec_t d;
    bit [31:0] w;
    string name;
    if (!rvc) return decode32(raw);
    if (!expand16(raw[15:0], w, name)) begin
      d = decode32(32'h0000_0000);
      d.inst = 32'h0;
      d.name = {name, " (reserved)"};
      return d;
    end
    d = decode32(w);
    d.name = {name, " -> ", d.name};
    return d;
  endfunction

  // Stack action of a direct jump at a block exit
  function automatic ras_op_e jal_ras_op(bit [31:0] w);
    if (w[6:0] == OP_JAL && (w[11:7] == 5'd1 || w[11:7] == 5'd5)) return RAS_PUSH;
    return RAS_NONE;
  endfunction

endpackage
