// One table's queue of pending updates. Up to PUSHES items enter a cycle in port order and the
// head leaves on a pop. Items are packed toward the tail by the push ports below them, so the
// queue stays a bank of registers with decoded write enables.
module lk_hist_updq_fifo #(
    parameter int DEPTH  = 16,
    parameter int WIDTH  = 32,
    parameter int PUSHES = 2
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [     PUSHES-1:0]            i_push,
    input  logic [     PUSHES-1:0][WIDTH-1:0] i_data,
    input  logic                              i_pop,
    output logic [      WIDTH-1:0]            o_head,
    output logic [$clog2(DEPTH):0]            o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;

  logic [WIDTH-1:0] slot_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;

  logic [PUSHES-1:0][PTR_W-1:0] place;
  logic [CNT_W-1:0] push_count;

  // Place of each pushed item
  always_comb begin
    push_count = '0;
    for (int p = 0; p < PUSHES; p++) begin
      place[p]   = tail_r + PTR_W'(push_count);
      push_count = push_count + CNT_W'(i_push[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_pop) head_r <= head_r + PTR_W'(1);
      tail_r  <= tail_r + PTR_W'(push_count);
      count_r <= count_r + push_count - CNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < DEPTH; s++) begin
      for (int p = 0; p < PUSHES; p++) begin
        if (i_push[p] && (place[p] == PTR_W'(s))) slot_r[s] <= i_data[p];
      end
    end
  end

  assign o_head  = slot_r[head_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      (int'(count_r) + int'(push_count) - int'(i_pop)) <= DEPTH)
  else $error("lk_hist_updq_fifo: queue overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_pop |-> (count_r != '0))
  else $error("lk_hist_updq_fifo: pop from an empty queue");
`endif

endmodule
