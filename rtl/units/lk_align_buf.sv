// Instruction buffer between align and decode
// Entry 0 is always the oldest instruction, so the read lanes are fixed entries and need no
// rotation. A read takes every presented lane, so the entries only ever shift by the read width
// or empty, and new instructions are written behind what remains. Every write lane lands in a
// free entry whether or not it is counted, which keeps the late count off the entry muxes.
module lk_align_buf
  import lk_pkg::*;
#(
    parameter int DEPTH = IBUF_DEPTH,
    parameter int WRITE = SLOTS,
    parameter int READ = DEC_WIDTH,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int WRITE_W = $clog2(WRITE + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_write_valid,
    input  logic  [WRITE_W-1:0] i_write_count,
    input  inst_t [  WRITE-1:0] i_write,
    output logic  [COUNT_W-1:0] o_count,
    output inst_t [   READ-1:0] o_inst,
    output logic  [   READ-1:0] o_inst_valid,
    input  logic                i_inst_ready
);

  logic  [COUNT_W-1:0] count_r;
  logic  [COUNT_W-1:0] count_nxt;
  logic  [COUNT_W-1:0] base;
  logic                read;
  logic                shift;
  inst_t [  DEPTH-1:0] entry_r;
  inst_t [  DEPTH-1:0] entry_nxt;

  // Read
  assign read  = i_inst_ready && (count_r != '0);
  assign shift = read && (count_r > COUNT_W'(READ));

  always_comb begin
    if (!read) begin
      base = count_r;
    end else if (shift) begin
      base = count_r - COUNT_W'(READ);
    end else begin
      base = '0;
    end
  end

  assign count_nxt = i_flush ? '0 : base + COUNT_W'(i_write_count);

  // Shift and write
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (shift && (i + READ < DEPTH)) begin
        entry_nxt[i] = entry_r[(i+READ)%DEPTH];
      end else begin
        entry_nxt[i] = entry_r[i];
      end
      for (int k = 0; k < WRITE; k++) begin
        // Compared one bit wider, so an uncounted lane past the last entry cannot wrap onto
        // a waiting instruction
        if (i_write_valid && ((COUNT_W + 1)'(base) + (COUNT_W + 1)'(k) == (COUNT_W + 1)'(i))) begin
          entry_nxt[i] = i_write[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  // Outputs
  always_comb begin
    for (int lane = 0; lane < READ; lane++) begin
      o_inst[lane] = entry_r[lane];
      o_inst_valid[lane] = count_r > COUNT_W'(lane);
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) count_r <= COUNT_W'(DEPTH))
  else $error("instruction buffer count %0d past its depth", count_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      !i_flush |-> ({1'b0, base} + (COUNT_W + 1)'(i_write_count) <= (COUNT_W + 1)'(DEPTH)))
  else $error("instruction buffer written past its depth");

  a_write_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_write_count <= WRITE_W'(WRITE))
  else $error("more than %0d instructions written in one cycle", WRITE);

  a_lanes_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      (o_inst_valid & (o_inst_valid + 1'b1)) == '0)
  else $error("instruction lanes not contiguous from lane 0");
`endif

endmodule
