// Stack view of both blocks of a pair in P2, and the block each one's select
// entry picks after a return. Block 0 sees the speculative stack as it is, and
// block 1 sees it after block 0's action, picked by that action from candidates
// formed beside block 0's exit priority. Each candidate is compared with the
// L0's second block here, so only the final pick follows the exit.
module lk_bp_sel_ras
  import lk_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_valid,
    input  ras_top_t                                i_ras_top,
    input  sel_entry_t [       1:0]                 i_sel,
    input  pc_t                                     i_claim_second,
    input  logic       [LINE_W-4:0]                 i_claim_hi_inc,
    input  logic       [LINE_W-4:0]                 i_claim_hi_dec,
    input  line_t      [       4:0]                 i_first_lines,
    input  line_t                                   i_first_line_above,
    input  ras_op_e                                 i_first_ras_op,
    input  pc_t                                     i_first_ret_addr,
    input  logic                                    i_first_ret_match,
    input  logic       [ SLOTS-1:0]                 i_first_exit_hot,
    input  logic       [ SLOTS-1:0][LINE_OFF_W-1:0] i_first_slot_ret_low,
    input  logic       [ SLOTS-1:0]                 i_first_slot_ret_up,
    output pc_t        [       1:0]                 o_ras_top,
    output pc_t        [       1:0]                 o_ras_below,
    output pc_t        [       1:0]                 o_ras_c2,
    output logic       [       1:0]                 o_ras_top_match,
    output logic       [       1:0]                 o_ras_below_match,
    output logic       [       1:0]                 o_ras_c2_match
);

  localparam int TOPS = 3;

  // Line offset of a near select code from the line of the next start
  function automatic logic signed [2:0] line_delta(sel_code_e code, logic line);
    logic signed [2:0] delta;
    unique case (code)
      SEL_PREV:  delta = -3'sd1;
      SEL_NEXT:  delta = 3'sd1;
      SEL_NEXT2: delta = 3'sd2;
      default:   delta = 3'sd0;
    endcase
    return delta + 3'(line);
  endfunction

  // Stack top and the entry below it for each block
  always_comb begin
    o_ras_top[0]   = i_ras_top.top[0];
    o_ras_below[0] = i_ras_top.top[1];
    unique case (i_first_ras_op)
      RAS_PUSH: begin
        o_ras_top[1]   = i_first_ret_addr;
        o_ras_below[1] = i_ras_top.top[0];
      end
      RAS_POP_PUSH: begin
        o_ras_top[1]   = i_first_ret_addr;
        o_ras_below[1] = i_ras_top.top[1];
      end
      RAS_POP: begin
        o_ras_top[1]   = i_ras_top.top[1];
        o_ras_below[1] = i_ras_top.top[2];
      end
      default: begin
        o_ras_top[1]   = i_ras_top.top[0];
        o_ras_below[1] = i_ras_top.top[1];
      end
    endcase
  end

  // Block selected after a return exit, from each entry the stack top can be:
  // block 0's entry after the top, block 1's after the top or the one below.
  // Block 0's return address is placed on block 0's lines, so no add follows
  // block 0's exit.
  pc_t        [TOPS-1:0] top_next;
  sel_entry_t [TOPS-1:0] top_sel;
  pc_t        [TOPS-1:0] top_c2;
  logic       [TOPS-1:0] top_c2_match;

  assign top_next = {i_ras_top.top[1], i_ras_top.top[0], i_ras_top.top[0]};
  assign top_sel  = {i_sel[1], i_sel[1], i_sel[0]};

  for (genvar t = 0; t < TOPS; t++) begin : g_top_c2
    lk_bp_sel_c2 u_c2 (
        .i_next        (top_next[t]),
        .i_is_fall     (top_sel[t].code == SEL_FALL),
        .i_delta       (line_delta(top_sel[t].code, top_sel[t].line)),
        .i_offset      (top_sel[t].offset),
        .i_claim       (i_claim_second),
        .i_claim_hi_inc(i_claim_hi_inc),
        .i_claim_hi_dec(i_claim_hi_dec),
        .o_c2          (top_c2[t]),
        .o_match       (top_c2_match[t])
    );
  end

  line_t [6:1] first_lines;
  pc_t         ret_c2;
  logic        ret_c2_match;

  always_comb begin
    for (int j = 0; j < 5; j++) first_lines[j+1] = i_first_lines[j];
    first_lines[6] = i_first_line_above;
  end

  // After a return in block 1 that pops block 0's return address, the line of
  // the selected block is one of block 0's lines, picked by where that address
  // lies and by block 1's code. Every slot of block 0 gets its pick and its
  // compare with the claim beside the exit priority.
  logic [      6:1]      claim_first_line_is;
  logic [SLOTS-1:0][6:1] slot_ret_c2_line;
  logic [SLOTS-1:0][5:0] slot_ret_c2_low;
  logic [SLOTS-1:0]      slot_ret_c2_match;
  logic [      6:1]      ret_c2_line_hot;
  logic [      5:0]      ret_c2_low;

  always_comb begin
    for (int x = 1; x <= 6; x++) begin
      claim_first_line_is[x] = i_claim_second[PC_W-1:LINE_OFF_W] == first_lines[x];
    end
    for (int i = 0; i < SLOTS; i++) begin
      logic signed [3:0] step;
      logic upper_half;
      logic page_end;
      upper_half = i_first_slot_ret_low[i][5];
      step = (i_sel[1].code == SEL_FALL) ? 4'(upper_half) :
          4'(line_delta(i_sel[1].code, i_sel[1].line));
      step = step + 4'sd2 + 4'(i_first_slot_ret_up[i]);
      for (int x = 1; x <= 6; x++) slot_ret_c2_line[i][x] = step == 4'(x);
      page_end = upper_half && (i_first_slot_ret_up[i] ?
          (first_lines[3][LINE_OFF_W-1:0] == '1) : (first_lines[2][LINE_OFF_W-1:0] == '1));
      if (i_sel[1].code != SEL_FALL) slot_ret_c2_low[i] = {i_sel[1].offset, 1'b0};
      else slot_ret_c2_low[i] = {!upper_half, page_end ? 5'd0 : i_first_slot_ret_low[i][4:0]};
      slot_ret_c2_match[i] = |(slot_ret_c2_line[i] & claim_first_line_is) &&
          (i_claim_second[LINE_OFF_W-1:0] == slot_ret_c2_low[i]);
    end
  end

  always_comb begin
    line_t line;
    ret_c2_line_hot = '0;
    ret_c2_low = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i_first_exit_hot[i]) begin
        ret_c2_line_hot = ret_c2_line_hot | slot_ret_c2_line[i];
        ret_c2_low = ret_c2_low | slot_ret_c2_low[i];
      end
    end
    line = '0;
    for (int x = 1; x <= 6; x++) line = line | ({LINE_W{ret_c2_line_hot[x]}} & first_lines[x]);
    ret_c2 = {line, ret_c2_low};
  end

  assign ret_c2_match = |(i_first_exit_hot & slot_ret_c2_match);

  assign o_ras_c2[0]  = top_c2[0];

  always_comb begin
    unique case (i_first_ras_op)
      RAS_PUSH, RAS_POP_PUSH: o_ras_c2[1] = ret_c2;
      RAS_POP: o_ras_c2[1] = top_c2[2];
      default: o_ras_c2[1] = top_c2[1];
    endcase
  end

  // Stack candidates against the L0's second block
  logic [TOPS-1:0] top_match;

  always_comb begin
    for (int t = 0; t < TOPS; t++) begin
      top_match[t] = i_claim_second == i_ras_top.top[t];
    end
  end

  assign o_ras_top_match[0]   = top_match[0];
  assign o_ras_below_match[0] = top_match[1];
  assign o_ras_c2_match[0]    = top_c2_match[0];

  always_comb begin
    unique case (i_first_ras_op)
      RAS_PUSH: begin
        o_ras_top_match[1]   = i_first_ret_match;
        o_ras_below_match[1] = top_match[0];
        o_ras_c2_match[1]    = ret_c2_match;
      end
      RAS_POP_PUSH: begin
        o_ras_top_match[1]   = i_first_ret_match;
        o_ras_below_match[1] = top_match[1];
        o_ras_c2_match[1]    = ret_c2_match;
      end
      RAS_POP: begin
        o_ras_top_match[1]   = top_match[1];
        o_ras_below_match[1] = top_match[2];
        o_ras_c2_match[1]    = top_c2_match[2];
      end
      default: begin
        o_ras_top_match[1]   = top_match[0];
        o_ras_below_match[1] = top_match[1];
        o_ras_c2_match[1]    = top_c2_match[1];
      end
    endcase
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_ret_c2_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_valid && (i_first_ras_op inside {RAS_PUSH, RAS_POP_PUSH})
      |-> ret_c2_match == (ret_c2 == i_claim_second))
  else $error("lk_bp_sel_ras: parallel compare of the block after a return disagrees");
`endif

endmodule
