// Random traffic on one lk_rf_1r1w, checked against an associative-array model

module lk_rf_1r1w_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 3000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int HOT_ADDRS = 4;
  localparam int MAX_REPORTS = 8;

  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_mask;
  logic [WIDTH-1:0] wr_data;

  lk_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk(i_clk),
      .i_rd_en(rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en(wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_mask(wr_mask),
      .i_wr_data(wr_data)
  );

  // Reference model, every word written whole before it is read
  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  bit expected_valid;
  logic [ADDR_WIDTH-1:0] hot[HOT_ADDRS];

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'(lk_ram_check_pkg::random_bits(WIDTH));
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    int pick = $urandom_range(99);
    if (pick < 40) begin
      return hot[$urandom_range(HOT_ADDRS-1)];
    end
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  // Full, empty or random mask
  function automatic logic [WIDTH-1:0] random_mask();
    int pick = $urandom_range(9);
    if (pick < 3) begin
      return '1;
    end else if (pick == 3) begin
      return '0;
    end
    return random_word();
  endfunction

  task automatic check_output();
    if (!expected_valid) begin
      return;
    end
    o_checks++;
    if (rd_data !== expected) begin
      o_errors++;
      if (o_errors <= MAX_REPORTS) begin
        $error("lk_rf_1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      end
    end
  endtask

  // One read and one write, applied on the falling edge and taken on the next rising edge. The
  // read sees the model before the write of its own cycle.
  task automatic drive(input logic read, input logic [ADDR_WIDTH-1:0] read_addr, input logic write,
                       input logic [ADDR_WIDTH-1:0] write_addr, input logic [WIDTH-1:0] mask,
                       input logic [WIDTH-1:0] data);
    @(negedge i_clk);
    check_output();
    rd_en   = read;
    rd_addr = read_addr;
    wr_en   = write;
    wr_addr = write_addr;
    wr_mask = mask;
    wr_data = data;
    if (read) begin
      expected_valid = model.exists(int'(read_addr));
      if (expected_valid) begin
        expected = model[int'(read_addr)];
      end
    end
    if (write && model.exists(int'(write_addr))) begin
      model[int'(write_addr)] = (model[int'(write_addr)] & ~mask) | (data & mask);
    end else if (write && mask == '1) begin
      model[int'(write_addr)] = data;
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    expected_valid = 1'b0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_mask = '0;
    wr_data = '0;
    for (int index = 0; index < HOT_ADDRS; index++) begin
      hot[index] = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end

    // Fill every word whole, reading now and then in the same cycle
    for (int index = 0; index < DEPTH; index++) begin
      drive(logic'($urandom_range(1)), random_addr(), 1'b1, ADDR_WIDTH'(index), '1, random_word());
    end

    // Reads, masked writes, both, and idle cycles
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int pick = $urandom_range(99);
      automatic logic [ADDR_WIDTH-1:0] where = random_addr();
      if (pick < 30) begin
        drive(1'b1, where, 1'b0, random_addr(), random_mask(), random_word());
      end else if (pick < 55) begin
        drive(logic'($urandom_range(1)), random_addr(), 1'b1, where, random_mask(), random_word());
      end else if (pick < 75) begin
        drive(1'b1, where, 1'b1, where, random_mask(), random_word());
      end else if (pick < 90) begin
        drive(1'b1, random_addr(), 1'b1, random_addr(), random_mask(), random_word());
      end else begin
        drive(1'b0, random_addr(), 1'b0, random_addr(), random_mask(), random_word());
      end
    end

    drive(1'b0, '0, 1'b0, '0, '0, '0);
    @(negedge i_clk);
    check_output();
    o_done = 1'b1;
  end

endmodule
