// Random traffic on one lk_ram_2copy_wbuf, checked against an associative-array model

module lk_ram_2copy_wbuf_check #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int ENTRIES = 4,
    parameter int CYCLES = 4000,
    parameter int MACRO_CHARGE_BITS = 1024
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int READS = 3;
  localparam int HOT_ADDRS = 3;
  localparam int MAX_REPORTS = 8;

  logic                                     rst_n;
  logic [              1:0]                 rd_en;
  logic [              1:0][ADDR_WIDTH-1:0] rd_addr;
  logic [              1:0][     WIDTH-1:0] rd_data;
  logic                                     upd_en;
  logic [   ADDR_WIDTH-1:0]                 upd_addr;
  logic [        WIDTH-1:0]                 upd_data;
  logic                                     wr_en;
  logic [   ADDR_WIDTH-1:0]                 wr_addr;
  logic [        WIDTH-1:0]                 wr_data;
  logic                                     fill_en;
  logic [   ADDR_WIDTH-1:0]                 fill_addr;
  logic [        WIDTH-1:0]                 fill_data;
  logic [$clog2(ENTRIES):0]                 count;

  lk_ram_2copy_wbuf #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO_CHARGE_BITS(MACRO_CHARGE_BITS),
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .i_upd_en   (upd_en),
      .i_upd_addr (upd_addr),
      .o_upd_data (upd_data),
      .i_wr_en    (wr_en),
      .i_wr_addr  (wr_addr),
      .i_wr_data  (wr_data),
      .i_fill_en  (fill_en),
      .i_fill_addr(fill_addr),
      .i_fill_data(fill_data),
      .o_count    (count)
  );

  // Reference model
  logic [WIDTH-1:0] model[int];
  logic [READS-1:0][WIDTH-1:0] expected;
  bit [READS-1:0] expected_valid;
  logic [ADDR_WIDTH-1:0] hot[HOT_ADDRS];
  int full_cycles;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'(lk_ram_check_pkg::random_bits(WIDTH));
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    int pick = $urandom_range(99);
    if (pick < 50) begin
      return hot[$urandom_range(HOT_ADDRS-1)];
    end
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  // Reads of the last cycle: lookup 0, lookup 1, update
  task automatic check_outputs();
    logic [READS-1:0][WIDTH-1:0] seen;
    seen = {upd_data, rd_data};
    for (int r = 0; r < READS; r++) begin
      if (expected_valid[r]) begin
        o_checks++;
        if (seen[r] !== expected[r]) begin
          o_errors++;
          if (o_errors <= MAX_REPORTS) begin
            $error("lk_ram_2copy_wbuf %0dx%0d: read %0d returned %h, expected %h", DEPTH, WIDTH, r,
                   seen[r], expected[r]);
          end
        end
      end
    end
  endtask

  // One cycle of traffic. A write is made only while the buffer has a free entry, as the update
  // queue's room rule keeps it, and a read sees the write of its own cycle.
  task automatic cycle(input logic [1:0] lookups, input logic update, input logic write);
    logic [ADDR_WIDTH-1:0] where;
    @(negedge i_clk);
    check_outputs();
    expected_valid = '0;
    if (int'(count) == ENTRIES) full_cycles++;
    where   = random_addr();
    wr_en   = write && (int'(count) < ENTRIES);
    wr_addr = where;
    wr_data = random_word();
    if (wr_en) model[int'(where)] = wr_data;
    rd_en = lookups;
    upd_en = update && !lookups[1];
    rd_addr = {random_addr(), random_addr()};
    upd_addr = random_addr();
    for (int r = 0; r < READS; r++) begin
      logic enabled;
      logic [ADDR_WIDTH-1:0] addr;
      enabled = (r < 2) ? rd_en[r] : upd_en;
      addr = (r < 2) ? rd_addr[r] : upd_addr;
      if (enabled && model.exists(int'(addr))) begin
        expected_valid[r] = 1'b1;
        expected[r] = model[int'(addr)];
      end
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    full_cycles = 0;
    expected_valid = '0;
    rst_n = 1'b0;
    rd_en = '0;
    rd_addr = '0;
    upd_en = 1'b0;
    upd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    fill_en = 1'b0;
    fill_addr = '0;
    fill_data = '0;
    for (int index = 0; index < HOT_ADDRS; index++) begin
      hot[index] = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    // Fill every row as the reset walk does
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge i_clk);
      fill_en = 1'b1;
      fill_addr = ADDR_WIDTH'(index);
      fill_data = random_word();
      model[index] = fill_data;
    end
    @(negedge i_clk);
    fill_en = 1'b0;

    // Busy stretches with few free copies, then quieter ones in which the buffer drains
    for (int step = 0; step < CYCLES; step++) begin
      automatic int pick = $urandom_range(99);
      automatic bit busy = ((step / 200) % 2) == 0;
      if (busy ? pick < 70 : pick < 25) cycle(2'b11, 1'b0, $urandom_range(1));
      else if (busy ? pick < 85 : pick < 50) cycle(2'b01, $urandom_range(1), $urandom_range(1));
      else if (pick < 92) cycle(2'b00, 1'b1, $urandom_range(1));
      else cycle(2'b00, 1'b0, $urandom_range(1));
    end

    cycle('0, 1'b0, 1'b0);
    @(negedge i_clk);
    check_outputs();
    if (full_cycles == 0) begin
      o_errors++;
      $error("lk_ram_2copy_wbuf %0dx%0d: the buffer never filled", DEPTH, WIDTH);
    end
    o_done = 1'b1;
  end

endmodule
