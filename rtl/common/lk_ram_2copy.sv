// Two identical one-port copies give two lookups a cycle. A write goes to both
// copies at once, so it takes the whole array for its cycle. A copy takes its
// read address wherever i_rd_take is set, also in a write cycle, so the caller
// sets it only where a write would go to the same row. That keeps the late
// write decision off the address pins.

module lk_ram_2copy #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    parameter int MACRO_CHARGE_BITS = 1024
) (
    input logic i_clk,
    input logic [1:0] i_rd_en,
    input logic [1:0] i_rd_take,
    input logic [1:0][$clog2(DEPTH)-1:0] i_rd_addr,
    input logic i_wr_en,
    input logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input logic [WIDTH-1:0] i_wr_data,
    output logic [1:0][WIDTH-1:0] o_rd_data
);

  localparam int COPIES = 2;
  localparam int ADDR_WIDTH = $clog2(DEPTH);

  logic [COPIES-1:0] copy_en;
  logic [COPIES-1:0][ADDR_WIDTH-1:0] copy_addr;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    assign copy_en[copy]   = i_rd_en[copy] || i_wr_en;
    assign copy_addr[copy] = i_rd_take[copy] ? i_rd_addr[copy] : i_wr_addr;

    lk_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .MACRO_CHARGE_BITS(MACRO_CHARGE_BITS)
    ) u_ram (
        .i_clk(i_clk),
        .i_en(copy_en[copy]),
        .i_we(i_wr_en),
        .i_addr(copy_addr[copy]),
        .i_wdata(i_wr_data),
        .o_rdata(o_rd_data[copy])
    );
  end

`ifndef SYNTHESIS
  a_no_read_with_write :
  assert property (@(posedge i_clk) i_wr_en |-> (i_rd_en == '0))
  else $error("lk_ram_2copy: read enabled in a write cycle");

  a_wr_addr_in_range :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr) && (int'(i_wr_addr) < DEPTH))
  else $error("lk_ram_2copy: write address %0d out of range", i_wr_addr);

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_rd_check
    a_rd_take :
    assert property (@(posedge i_clk) i_rd_en[copy] || i_wr_en |->
        (i_rd_en[copy] ? i_rd_take[copy] : (!i_rd_take[copy] || (i_rd_addr[copy] == i_wr_addr))))
    else $error("lk_ram_2copy: copy %0d takes the wrong address", copy);

    a_rd_addr_in_range :
    assert property (@(posedge i_clk) i_rd_en[copy] |-> !$isunknown(
        i_rd_addr[copy]
    ) && (int'(i_rd_addr[copy]) < DEPTH))
    else $error("lk_ram_2copy: read address %0d out of range on copy %0d", i_rd_addr[copy], copy);
  end
`endif

endmodule
