// lk_btb_way against lk_ram_2copy_wbuf and a row model, under the same random traffic
//
// Both take the same lookups, update reads, writes and reset walk, and every output of the way
// (both lookups, the update read and the buffer count) must equal the wrapper's in every cycle.
// Reads of rows written before are also checked against an associative-array model, so a fault
// the two share still shows.
module tb_lk_btb_way;

  localparam int DEPTH = 1024;
  localparam int WIDTH = 239;
  localparam int ENTRIES = 2;
  localparam int CYCLES = 6000;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int READS = 3;
  localparam int HOT_ADDRS = 3;
  localparam int MAX_REPORTS = 8;
  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = DEPTH + CYCLES + 100;

  // Fewer would mean the traffic went wrong, not that the way is right
  localparam int MIN_CHECKS = 2000;

  logic                                 clk;
  logic                                 rst_n;
  logic [              1:0]             rd_en;
  logic [              1:0][ADDR_W-1:0] rd_addr;
  logic                                 upd_en;
  logic [       ADDR_W-1:0]             upd_addr;
  logic                                 wr_en;
  logic [       ADDR_W-1:0]             wr_addr;
  logic [        WIDTH-1:0]             wr_data;
  logic                                 fill_en;
  logic [       ADDR_W-1:0]             fill_addr;
  logic [        WIDTH-1:0]             fill_data;
  logic [              1:0][ WIDTH-1:0] way_rd_data;
  logic [        WIDTH-1:0]             way_upd_data;
  logic [$clog2(ENTRIES):0]             way_count;
  logic [              1:0][ WIDTH-1:0] ref_rd_data;
  logic [        WIDTH-1:0]             ref_upd_data;
  logic [$clog2(ENTRIES):0]             ref_count;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  lk_btb_way #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (way_rd_data),
      .i_upd_en   (upd_en),
      .i_upd_addr (upd_addr),
      .o_upd_data (way_upd_data),
      .i_wr_en    (wr_en),
      .i_wr_addr  (wr_addr),
      .i_wr_data  (wr_data),
      .i_fill_en  (fill_en),
      .i_fill_addr(fill_addr),
      .i_fill_data(fill_data),
      .o_count    (way_count)
  );

  lk_ram_2copy_wbuf #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .ENTRIES(ENTRIES)
  ) u_reference (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (ref_rd_data),
      .i_upd_en   (upd_en),
      .i_upd_addr (upd_addr),
      .o_upd_data (ref_upd_data),
      .i_wr_en    (wr_en),
      .i_wr_addr  (wr_addr),
      .i_wr_data  (wr_data),
      .i_fill_en  (fill_en),
      .i_fill_addr(fill_addr),
      .i_fill_data(fill_data),
      .o_count    (ref_count)
  );

  // Row model
  logic [WIDTH-1:0] model[int];
  logic [READS-1:0][WIDTH-1:0] expected;
  bit [READS-1:0] expected_valid;
  logic [ADDR_W-1:0] hot[HOT_ADDRS];
  bit reads_known;
  int errors;
  int model_checks;
  int match_checks;
  int full_cycles;
  int swap_cycles;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'(lk_ram_check_pkg::random_bits(WIDTH));
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    int pick = $urandom_range(99);
    if (pick < 50) begin
      return hot[$urandom_range(HOT_ADDRS-1)];
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic report(input string what, input logic [WIDTH-1:0] seen,
                        input logic [WIDTH-1:0] wanted);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("tb_lk_btb_way: %s returned %h, expected %h", what, seen, wanted);
    end
  endtask

  // Outputs of the cycle just ended: the way against the wrapper, and reads against the model
  task automatic check_outputs();
    logic [READS-1:0][WIDTH-1:0] seen;
    logic [READS-1:0][WIDTH-1:0] reference;
    seen = {way_upd_data, way_rd_data};
    reference = {ref_upd_data, ref_rd_data};
    match_checks++;
    if (way_count !== ref_count) begin
      report("count", WIDTH'(way_count), WIDTH'(ref_count));
    end
    for (int r = 0; r < READS; r++) begin
      if (reads_known && seen[r] !== reference[r]) begin
        report($sformatf("read %0d against the wrapper", r), seen[r], reference[r]);
      end
      if (expected_valid[r]) begin
        model_checks++;
        if (seen[r] !== expected[r]) begin
          report($sformatf("read %0d against the model", r), seen[r], expected[r]);
        end
      end
    end
  endtask

  // One cycle of traffic. A write is made only while the buffer has a free entry, as the update
  // queue's room rule keeps it, and a read sees the write of its own cycle.
  task automatic cycle(input logic [1:0] lookups, input logic update, input logic write);
    logic [ADDR_W-1:0] where;
    @(negedge clk);
    check_outputs();
    expected_valid = '0;
    if (int'(ref_count) == ENTRIES) full_cycles++;
    where   = random_addr();
    wr_en   = write && (int'(ref_count) < ENTRIES);
    wr_addr = where;
    wr_data = random_word();
    if (wr_en) model[int'(where)] = wr_data;
    rd_en = lookups;
    upd_en = update && !lookups[1];
    rd_addr = {random_addr(), random_addr()};
    upd_addr = random_addr();
    if (u_reference.swap) swap_cycles++;
    for (int r = 0; r < READS; r++) begin
      logic enabled;
      logic [ADDR_W-1:0] addr;
      enabled = (r < 2) ? rd_en[r] : upd_en;
      addr = (r < 2) ? rd_addr[r] : upd_addr;
      if (enabled && model.exists(int'(addr))) begin
        expected_valid[r] = 1'b1;
        expected[r] = model[int'(addr)];
      end
    end
  endtask

  initial begin
    errors = 0;
    model_checks = 0;
    match_checks = 0;
    full_cycles = 0;
    swap_cycles = 0;
    reads_known = 1'b0;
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
      hot[index] = ADDR_W'($urandom_range(DEPTH - 1));
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Fill every row as the reset walk does
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      fill_en = 1'b1;
      fill_addr = ADDR_W'(index);
      fill_data = random_word();
      model[index] = fill_data;
    end
    @(negedge clk);
    fill_en = 1'b0;
    reads_known = 1'b1;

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
    @(negedge clk);
    check_outputs();

    if (full_cycles == 0) begin
      errors++;
      $error("tb_lk_btb_way: the buffer never filled");
    end
    if (swap_cycles == 0) begin
      errors++;
      $error("tb_lk_btb_way: no lookup moved to copy 1");
    end
    if (model_checks < MIN_CHECKS) begin
      errors++;
      $error("tb_lk_btb_way: only %0d reads checked against the model", model_checks);
    end
    $display("tb_lk_btb_way: %0d cycles compared, %0d reads against the model, %0d full, %0d swaps",
             match_checks, model_checks, full_cycles, swap_cycles);
    if (errors == 0) $display("tb_lk_btb_way: PASS");
    else $error("tb_lk_btb_way: FAIL with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_lk_btb_way: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
