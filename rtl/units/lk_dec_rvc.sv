// RV64C expansion of one compressed instruction into its 32-bit equivalent
module lk_dec_rvc (
    input  logic [15:0] i_half,
    output logic [31:0] o_inst,
    output logic        o_illegal
);

  localparam logic [6:0] OP_LOAD = 7'b0000011;
  localparam logic [6:0] OP_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OP_IMM = 7'b0010011;
  localparam logic [6:0] OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OP_STORE = 7'b0100011;
  localparam logic [6:0] OP_STORE_FP = 7'b0100111;
  localparam logic [6:0] OP_OP = 7'b0110011;
  localparam logic [6:0] OP_LUI = 7'b0110111;
  localparam logic [6:0] OP_OP_32 = 7'b0111011;
  localparam logic [6:0] OP_BRANCH = 7'b1100011;
  localparam logic [6:0] OP_JALR = 7'b1100111;
  localparam logic [6:0] OP_JAL = 7'b1101111;
  localparam logic [31:0] EBREAK = 32'h0010_0073;

  localparam logic [4:0] X0 = 5'd0;
  localparam logic [4:0] RA = 5'd1;
  localparam logic [4:0] SP = 5'd2;

  // Encoders of the base formats
  function automatic logic [31:0] enc_i(logic [11:0] value, logic [4:0] base, logic [2:0] minor,
                                        logic [4:0] dest, logic [6:0] major);
    return {value, base, minor, dest, major};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] value, logic [4:0] source, logic [4:0] base,
                                        logic [2:0] minor, logic [6:0] major);
    return {value[11:5], source, base, minor, value[4:0], major};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] upper, logic [4:0] source, logic [4:0] base,
                                        logic [2:0] minor, logic [4:0] dest, logic [6:0] major);
    return {upper, source, base, minor, dest, major};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] value, logic [4:0] source, logic [4:0] base,
                                        logic [2:0] minor);
    return {value[12], value[10:5], source, base, minor, value[4:1], value[11], OP_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] value, logic [4:0] dest);
    return {value[20], value[10:1], value[11], value[19:12], dest, OP_JAL};
  endfunction

  // Fields
  logic [ 1:0] quadrant;
  logic [ 2:0] minor_op;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs2_short;
  logic [ 4:0] rs1_short;
  logic [11:0] imm6;
  logic [ 5:0] shamt;
  logic [11:0] addi4spn_imm;
  logic [11:0] ld_imm;
  logic [11:0] lw_imm;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [20:1] j_imm;
  logic [12:1] b_imm;
  logic [11:0] lwsp_imm;
  logic [11:0] ldsp_imm;
  logic [11:0] swsp_imm;
  logic [11:0] sdsp_imm;

  assign quadrant = i_half[1:0];
  assign minor_op = i_half[15:13];
  assign rd_full = i_half[11:7];
  assign rs2_full = i_half[6:2];
  assign rd_short = {2'b01, i_half[4:2]};
  assign rs2_short = {2'b01, i_half[4:2]};
  assign rs1_short = {2'b01, i_half[9:7]};
  assign imm6 = {{6{i_half[12]}}, i_half[12], i_half[6:2]};
  assign shamt = {i_half[12], i_half[6:2]};
  assign addi4spn_imm = {2'b00, i_half[10:7], i_half[12:11], i_half[5], i_half[6], 2'b00};
  assign ld_imm = {4'b0000, i_half[6:5], i_half[12:10], 3'b000};
  assign lw_imm = {5'b00000, i_half[5], i_half[12:10], i_half[6], 2'b00};
  assign addi16sp_imm = {{3{i_half[12]}}, i_half[4:3], i_half[5], i_half[2], i_half[6], 4'b0000};
  assign lui_imm = {{15{i_half[12]}}, i_half[6:2]};
  assign j_imm = {
    {10{i_half[12]}},
    i_half[8],
    i_half[10:9],
    i_half[6],
    i_half[7],
    i_half[2],
    i_half[11],
    i_half[5:3]
  };
  assign b_imm = {{5{i_half[12]}}, i_half[6:5], i_half[2], i_half[11:10], i_half[4:3]};
  assign lwsp_imm = {4'b0000, i_half[3:2], i_half[12], i_half[6:4], 2'b00};
  assign ldsp_imm = {3'b000, i_half[4:2], i_half[12], i_half[6:5], 3'b000};
  assign swsp_imm = {4'b0000, i_half[8:7], i_half[12:9], 2'b00};
  assign sdsp_imm = {3'b000, i_half[9:7], i_half[12:10], 3'b000};

  always_comb begin
    o_inst    = '0;
    o_illegal = 1'b0;
    unique case (quadrant)
      // Quadrant 0
      2'b00: begin
        unique case (minor_op)
          3'b000: begin
            o_inst    = enc_i(addi4spn_imm, SP, 3'b000, rd_short, OP_IMM);
            o_illegal = (addi4spn_imm == '0);
          end
          3'b001:  o_inst = enc_i(ld_imm, rs1_short, 3'b011, rd_short, OP_LOAD_FP);
          3'b010:  o_inst = enc_i(lw_imm, rs1_short, 3'b010, rd_short, OP_LOAD);
          3'b011:  o_inst = enc_i(ld_imm, rs1_short, 3'b011, rd_short, OP_LOAD);
          3'b101:  o_inst = enc_s(ld_imm, rs2_short, rs1_short, 3'b011, OP_STORE_FP);
          3'b110:  o_inst = enc_s(lw_imm, rs2_short, rs1_short, 3'b010, OP_STORE);
          3'b111:  o_inst = enc_s(ld_imm, rs2_short, rs1_short, 3'b011, OP_STORE);
          default: o_illegal = 1'b1;
        endcase
      end

      // Quadrant 1
      2'b01: begin
        unique case (minor_op)
          3'b000:  o_inst = enc_i(imm6, rd_full, 3'b000, rd_full, OP_IMM);
          3'b001: begin
            o_inst    = enc_i(imm6, rd_full, 3'b000, rd_full, OP_IMM_32);
            o_illegal = (rd_full == X0);
          end
          3'b010:  o_inst = enc_i(imm6, X0, 3'b000, rd_full, OP_IMM);
          3'b011: begin
            if (rd_full == SP) begin
              o_inst    = enc_i(addi16sp_imm, SP, 3'b000, SP, OP_IMM);
              o_illegal = (addi16sp_imm == '0);
            end else begin
              o_inst    = {lui_imm, rd_full, OP_LUI};
              o_illegal = (lui_imm == '0);
            end
          end
          3'b100: begin
            unique case (i_half[11:10])
              2'b00: o_inst = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OP_IMM);
              2'b01: o_inst = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OP_IMM);
              2'b10: o_inst = enc_i(imm6, rs1_short, 3'b111, rs1_short, OP_IMM);
              default: begin
                unique case ({
                  i_half[12], i_half[6:5]
                })
                  3'b000:
                  o_inst = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OP_OP);
                  3'b001:
                  o_inst = enc_r(7'b0000000, rs2_short, rs1_short, 3'b100, rs1_short, OP_OP);
                  3'b010:
                  o_inst = enc_r(7'b0000000, rs2_short, rs1_short, 3'b110, rs1_short, OP_OP);
                  3'b011:
                  o_inst = enc_r(7'b0000000, rs2_short, rs1_short, 3'b111, rs1_short, OP_OP);
                  3'b100:
                  o_inst = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OP_OP_32);
                  3'b101:
                  o_inst = enc_r(7'b0000000, rs2_short, rs1_short, 3'b000, rs1_short, OP_OP_32);
                  default: o_illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  o_inst = enc_j(j_imm, X0);
          3'b110:  o_inst = enc_b(b_imm, X0, rs1_short, 3'b000);
          default: o_inst = enc_b(b_imm, X0, rs1_short, 3'b001);
        endcase
      end

      // Quadrant 2
      2'b10: begin
        unique case (minor_op)
          3'b000:  o_inst = enc_i({6'b000000, shamt}, rd_full, 3'b001, rd_full, OP_IMM);
          3'b001:  o_inst = enc_i(ldsp_imm, SP, 3'b011, rd_full, OP_LOAD_FP);
          3'b010: begin
            o_inst    = enc_i(lwsp_imm, SP, 3'b010, rd_full, OP_LOAD);
            o_illegal = (rd_full == X0);
          end
          3'b011: begin
            o_inst    = enc_i(ldsp_imm, SP, 3'b011, rd_full, OP_LOAD);
            o_illegal = (rd_full == X0);
          end
          3'b100: begin
            if (!i_half[12]) begin
              if (rs2_full == X0) begin
                o_inst    = enc_i(12'd0, rd_full, 3'b000, X0, OP_JALR);
                o_illegal = (rd_full == X0);
              end else begin
                o_inst = enc_r(7'b0000000, rs2_full, X0, 3'b000, rd_full, OP_OP);
              end
            end else if (rs2_full == X0) begin
              o_inst = (rd_full == X0) ? EBREAK : enc_i(12'd0, rd_full, 3'b000, RA, OP_JALR);
            end else begin
              o_inst = enc_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OP_OP);
            end
          end
          3'b101:  o_inst = enc_s(sdsp_imm, rs2_full, SP, 3'b011, OP_STORE_FP);
          3'b110:  o_inst = enc_s(swsp_imm, rs2_full, SP, 3'b010, OP_STORE);
          default: o_inst = enc_s(sdsp_imm, rs2_full, SP, 3'b011, OP_STORE);
        endcase
      end

      // Not a compressed encoding
      default: o_illegal = 1'b1;
    endcase
  end

endmodule
