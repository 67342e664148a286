// Random traffic on one lk_ram_2copy, checked against an associative-array model

module lk_ram_2copy_check #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int CYCLES = 3000,
    parameter int MACRO_CHARGE_BITS = 1024
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int COPIES = 2;
  localparam int HOT_ADDRS = 4;
  localparam int MAX_REPORTS = 8;

  logic [COPIES-1:0] rd_en;
  logic [COPIES-1:0] rd_take;
  logic [COPIES-1:0][ADDR_WIDTH-1:0] rd_addr;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [COPIES-1:0][WIDTH-1:0] rd_data;

  lk_ram_2copy #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO_CHARGE_BITS(MACRO_CHARGE_BITS)
  ) u_dut (
      .i_clk(i_clk),
      .i_rd_en(rd_en),
      .i_rd_take(rd_take),
      .i_rd_addr(rd_addr),
      .i_wr_en(wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .o_rd_data(rd_data)
  );

  // Reference model
  logic [WIDTH-1:0] model[int];
  logic [COPIES-1:0][WIDTH-1:0] expected;
  bit [COPIES-1:0] expected_valid;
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

  // Each lookup keeps the data of its own last read
  task automatic check_outputs();
    for (int copy = 0; copy < COPIES; copy++) begin
      if (expected_valid[copy]) begin
        o_checks++;
        if (rd_data[copy] !== expected[copy]) begin
          o_errors++;
          if (o_errors <= MAX_REPORTS) begin
            $error("lk_ram_2copy %0dx%0d: lookup %0d read %h, expected %h", DEPTH, WIDTH, copy,
                   rd_data[copy], expected[copy]);
          end
        end
      end
    end
  endtask

  task automatic write(input logic [ADDR_WIDTH-1:0] where, input logic [WIDTH-1:0] data);
    @(negedge i_clk);
    check_outputs();
    rd_en = '0;
    rd_addr = {random_addr(), random_addr()};

    // A copy may keep a read address in a write cycle only where it names the written row
    for (int copy = 0; copy < COPIES; copy++) begin
      rd_take[copy] = $urandom_range(1);
      if (rd_take[copy]) begin
        rd_addr[copy] = where;
      end
    end
    wr_en = 1'b1;
    wr_addr = where;
    wr_data = data;
    model[int'(where)] = data;
  endtask

  task automatic read(input logic [COPIES-1:0] enable,
                      input logic [COPIES-1:0][ADDR_WIDTH-1:0] where);
    @(negedge i_clk);
    check_outputs();
    rd_en   = enable;
    rd_take = enable;
    rd_addr = where;
    wr_en   = 1'b0;
    wr_addr = random_addr();
    wr_data = random_word();
    for (int copy = 0; copy < COPIES; copy++) begin
      if (enable[copy]) begin
        expected_valid[copy] = model.exists(int'(where[copy]));
        if (expected_valid[copy]) begin
          expected[copy] = model[int'(where[copy])];
        end
      end
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    expected_valid = '0;
    rd_en = '0;
    rd_take = '0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    for (int index = 0; index < HOT_ADDRS; index++) begin
      hot[index] = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end

    // Fill every word
    for (int index = 0; index < DEPTH; index++) begin
      write(ADDR_WIDTH'(index), random_word());
      if ($urandom_range(3) == 0) begin
        read(2'b11, {random_addr(), random_addr()});
      end
    end

    // Mixed lookups, writes and idle cycles
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int pick = $urandom_range(99);
      if (pick < 35) begin
        write(random_addr(), random_word());
      end else if (pick < 90) begin
        read(COPIES'($urandom_range(3)), {random_addr(), random_addr()});
      end else begin
        read('0, {random_addr(), random_addr()});
      end
    end

    read('0, '0);
    @(negedge i_clk);
    check_outputs();
    o_done = 1'b1;
  end

endmodule
