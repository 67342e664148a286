// Control-transfer type and direct target of one instruction
module lk_align_predecode
  import lk_pkg::*;
  import lk_align_pkg::*;
#(
    parameter int OFFSET = 0
) (
    input  logic       [          31:0] i_raw,
    input  pc_t                         i_start,
    input  logic       [LINE_LOW_W-1:0] i_last_line,
    output slot_type_e                  o_kind,
    output pc_t                         o_target,
    output logic                        o_fence_i
);

  logic                        rvc;
  logic       [           4:0] rd;
  logic       [           4:0] rs1;
  logic       [           4:0] c_rs1;
  logic       [           4:0] c_rs2;
  logic                        c_j;
  logic                        c_branch;
  logic                        c_jr;
  logic                        c_jalr;
  logic                        jal;
  logic                        jalr;
  logic                        branch;
  logic       [          20:0] imm;
  logic       [          21:0] offset;
  logic       [LINE_LOW_W-1:0] line_delta;
  slot_type_e                  cond_kind;

  function automatic logic is_link(logic [4:0] reg_index);
    return (reg_index == 5'd1) || (reg_index == 5'd5);
  endfunction

  // Compressed forms (RV64 has no c.jal)
  assign rvc = (i_raw[1:0] != 2'b11);
  assign c_rs1 = i_raw[11:7];
  assign c_rs2 = i_raw[6:2];
  assign c_j = rvc && (i_raw[1:0] == 2'b01) && (i_raw[15:13] == 3'b101);
  assign c_branch = rvc && (i_raw[1:0] == 2'b01) && (i_raw[15:14] == 2'b11);
  assign c_jr = rvc && (i_raw[1:0] == 2'b10) && (i_raw[15:12] == 4'b1000) && (c_rs2 == 5'd0) &&
      (c_rs1 != 5'd0);
  assign c_jalr = rvc && (i_raw[1:0] == 2'b10) && (i_raw[15:12] == 4'b1001) && (c_rs2 == 5'd0) &&
      (c_rs1 != 5'd0);

  // Full-size forms
  assign rd = i_raw[11:7];
  assign rs1 = i_raw[19:15];
  assign jal = !rvc && (i_raw[6:0] == 7'b1101111);
  assign jalr = !rvc && (i_raw[6:0] == 7'b1100111) && (i_raw[14:12] == 3'b000);
  assign branch = !rvc && (i_raw[6:0] == 7'b1100011) && (i_raw[14:13] != 2'b01);
  assign o_fence_i = !rvc && (i_raw[6:0] == 7'b0001111) && (i_raw[14:12] == 3'b001);

  // Immediates
  always_comb begin
    if (c_j) begin
      imm = {
        {9{i_raw[12]}},
        i_raw[12],
        i_raw[8],
        i_raw[10:9],
        i_raw[6],
        i_raw[7],
        i_raw[2],
        i_raw[11],
        i_raw[5:3],
        1'b0
      };
    end else if (c_branch) begin
      imm = {{12{i_raw[12]}}, i_raw[12], i_raw[6:5], i_raw[2], i_raw[11:10], i_raw[4:3], 1'b0};
    end else if (jal) begin
      imm = {i_raw[31], i_raw[19:12], i_raw[20], i_raw[30:21], 1'b0};
    end else begin
      imm = {{8{i_raw[31]}}, i_raw[31], i_raw[7], i_raw[30:25], i_raw[11:8], 1'b0};
    end
  end

  // The slot's place in the block joins the short immediate first, so the block start goes
  // through one add rather than two
  assign offset = {imm[20], imm} + 22'(OFFSET);
  assign o_target = i_start + {{(PC_W - 22) {offset[21]}}, offset};

  // Near class against the line of the last halfword. Branch offsets stay within 65 lines, so
  // the low eight line bits give the delta exactly.
  assign line_delta = o_target[LINE_OFF_W+:LINE_LOW_W] - i_last_line;

  always_comb begin
    case (line_delta)
      8'hff:   cond_kind = SLOT_COND_PREV;
      8'h00:   cond_kind = SLOT_COND_SAME;
      8'h01:   cond_kind = SLOT_COND_NEXT;
      8'h02:   cond_kind = SLOT_COND_NEXT2;
      default: cond_kind = SLOT_COND_LONG;
    endcase
  end

  // Stack hints of the link registers
  always_comb begin
    o_kind = SLOT_NONE;
    if (c_branch || branch) begin
      o_kind = cond_kind;
    end else if (c_j) begin
      o_kind = SLOT_JUMP;
    end else if (jal) begin
      o_kind = is_link(rd) ? SLOT_CALL : SLOT_JUMP;
    end else if (c_jr) begin
      o_kind = is_link(c_rs1) ? SLOT_RET : SLOT_IJUMP;
    end else if (c_jalr) begin
      o_kind = (c_rs1 == 5'd5) ? SLOT_CORET : SLOT_ICALL;
    end else if (jalr) begin
      if (is_link(rd)) begin
        o_kind = (is_link(rs1) && (rs1 != rd)) ? SLOT_CORET : SLOT_ICALL;
      end else begin
        o_kind = is_link(rs1) ? SLOT_RET : SLOT_IJUMP;
      end
    end
  end

endmodule
