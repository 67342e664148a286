// Block selected after a next start that comes straight from a register (long
// target, indirect target, stack entry, fall-through): its fall-through, or a
// near line a few lines away. Only the three low line bits are added, and the
// upper bits pick their increment or decrement. The compare with the L0's claim
// checks the upper bits against the claim's own increment and decrement, so no
// carry chain lies on the compare.
module lk_bp_sel_c2
  import lk_pkg::*;
(
    input  pc_t                          i_next,
    input  logic                         i_is_fall,
    input  logic signed [           2:0] i_delta,
    input  logic        [NEAR_OFF_W-1:0] i_offset,
    input  pc_t                          i_claim,
    input  logic        [    LINE_W-4:0] i_claim_hi_inc,
    input  logic        [    LINE_W-4:0] i_claim_hi_dec,
    output pc_t                          o_c2,
    output logic                         o_match
);

  localparam int LOW_W = 3;
  localparam int HI_W = LINE_W - LOW_W;

  logic        [ HI_W-1:0] hi;
  logic        [ HI_W-1:0] hi_inc;
  logic        [ HI_W-1:0] hi_dec;
  logic        [ HI_W-1:0] claim_hi;
  logic signed [LOW_W+1:0] low_sum;
  logic signed [LOW_W+1:0] step;
  logic                    carry_up;
  logic                    carry_down;
  logic        [LOW_W-1:0] line_low;
  logic        [      5:0] low_bits;
  logic                    page_end;

  assign hi = i_next[PC_W-1:LINE_OFF_W+LOW_W];
  assign claim_hi = i_claim[PC_W-1:LINE_OFF_W+LOW_W];

  assign hi_inc = hi + HI_W'(1);
  assign hi_dec = hi - HI_W'(1);

  // The fall-through moves to the next line when bit 5 is set
  assign step = i_is_fall ? (LOW_W + 2)'({1'b0, i_next[5]}) : (LOW_W + 2)'(i_delta);
  assign low_sum = $signed({2'b00, i_next[LINE_OFF_W+LOW_W-1:LINE_OFF_W]}) + step;
  assign carry_down = low_sum < 0;
  assign carry_up = !carry_down && low_sum[LOW_W];
  assign line_low = low_sum[LOW_W-1:0];

  assign page_end = i_next[PAGE_OFF_W-1:5] == '1;
  assign low_bits = i_is_fall ? {!i_next[5], page_end ? 5'd0 : i_next[4:0]} : {i_offset, 1'b0};

  assign o_c2 = {carry_down ? hi_dec : carry_up ? hi_inc : hi, line_low, low_bits};

  assign o_match = (i_claim[LINE_OFF_W+LOW_W-1:0] == {line_low, low_bits}) &&
      (carry_down ? (i_claim_hi_inc == hi) : carry_up ? (i_claim_hi_dec == hi) : (claim_hi == hi));

endmodule
