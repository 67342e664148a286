// Random traffic on one lk_ram_1p, checked against an associative-array model

module lk_ram_1p_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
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

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  lk_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk(i_clk),
      .i_en(en),
      .i_we(we),
      .i_addr(addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // Reference model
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

  // Data of the last read must sit on the output every cycle until the next read
  task automatic check_output();
    if (!expected_valid) begin
      return;
    end
    o_checks++;
    if (rdata !== expected) begin
      o_errors++;
      if (o_errors <= MAX_REPORTS) begin
        $error("lk_ram_1p %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  endtask

  // One access, applied on the falling edge and taken on the next rising edge
  task automatic drive(input logic access, input logic write, input logic [ADDR_WIDTH-1:0] where,
                       input logic [WIDTH-1:0] data);
    @(negedge i_clk);
    check_output();
    en = access;
    we = write;
    addr = where;
    wdata = data;
    if (access && write) begin
      model[int'(where)] = data;
    end else if (access) begin
      expected_valid = model.exists(int'(where));
      if (expected_valid) begin
        expected = model[int'(where)];
      end
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    expected_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int index = 0; index < HOT_ADDRS; index++) begin
      hot[index] = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end

    // Fill every word, reading back now and then
    for (int index = 0; index < DEPTH; index++) begin
      drive(1'b1, 1'b1, ADDR_WIDTH'(index), random_word());
      if ($urandom_range(3) == 0) begin
        drive(1'b1, 1'b0, random_addr(), '0);
      end
    end

    // Mixed reads, writes and idle cycles
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int pick = $urandom_range(99);
      if (pick < 45) begin
        drive(1'b1, 1'b0, random_addr(), random_word());
      end else if (pick < 85) begin
        drive(1'b1, 1'b1, random_addr(), random_word());
      end else begin
        drive(1'b0, logic'($urandom_range(1)), random_addr(), random_word());
      end
    end

    drive(1'b0, 1'b0, '0, '0);
    @(negedge i_clk);
    check_output();
    o_done = 1'b1;
  end

endmodule
