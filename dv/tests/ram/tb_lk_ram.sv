// RAM wrapper testbench over flop-built, single-macro and tiled shapes

module tb_lk_ram;

  localparam int CASES_1P = 10;
  localparam int CASES_2COPY = 4;
  localparam int CASES_RF = 5;
  localparam int CASES_WBUF = 3;
  localparam int CASES = CASES_1P + CASES_2COPY + CASES_RF + CASES_WBUF;
  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 20000;

  // Fewer would mean the traffic went wrong, not that the RAM is right
  localparam int MIN_CHECKS = 1000;

  logic clk;
  logic [CASES-1:0] done;
  int errors[CASES];
  int checks[CASES];

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // One-port cases: flops, one macro, padded macro, depth, width and both
  lk_ram_1p_check #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_flops_32x16 (
      .i_clk(clk),
      .o_done(done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  lk_ram_1p_check #(
      .DEPTH(20),
      .WIDTH(8)
  ) u_flops_20x8 (
      .i_clk(clk),
      .o_done(done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  lk_ram_1p_check #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_macro_64x256 (
      .i_clk(clk),
      .o_done(done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  lk_ram_1p_check #(
      .DEPTH(64),
      .WIDTH(176)
  ) u_macro_64x176 (
      .i_clk(clk),
      .o_done(done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  lk_ram_1p_check #(
      .DEPTH(1024),
      .WIDTH(128)
  ) u_depth_1024x128 (
      .i_clk(clk),
      .o_done(done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );

  lk_ram_1p_check #(
      .DEPTH(1024),
      .WIDTH(240)
  ) u_depth_1024x240 (
      .i_clk(clk),
      .o_done(done[5]),
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  lk_ram_1p_check #(
      .DEPTH(300),
      .WIDTH(32)
  ) u_depth_300x32 (
      .i_clk(clk),
      .o_done(done[6]),
      .o_errors(errors[6]),
      .o_checks(checks[6])
  );

  lk_ram_1p_check #(
      .DEPTH(256),
      .WIDTH(80)
  ) u_width_256x80 (
      .i_clk(clk),
      .o_done(done[7]),
      .o_errors(errors[7]),
      .o_checks(checks[7])
  );

  lk_ram_1p_check #(
      .DEPTH(1024),
      .WIDTH(80)
  ) u_both_1024x80 (
      .i_clk(clk),
      .o_done(done[8]),
      .o_errors(errors[8]),
      .o_checks(checks[8])
  );

  lk_ram_1p_check #(
      .DEPTH(128),
      .WIDTH(40)
  ) u_macro_128x40 (
      .i_clk(clk),
      .o_done(done[9]),
      .o_errors(errors[9]),
      .o_checks(checks[9])
  );

  // Two-copy cases
  lk_ram_2copy_check #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_2copy_flops_16x8 (
      .i_clk(clk),
      .o_done(done[10]),
      .o_errors(errors[10]),
      .o_checks(checks[10])
  );

  lk_ram_2copy_check #(
      .DEPTH(512),
      .WIDTH(56)
  ) u_2copy_depth_512x56 (
      .i_clk(clk),
      .o_done(done[11]),
      .o_errors(errors[11]),
      .o_checks(checks[11])
  );

  lk_ram_2copy_check #(
      .DEPTH(1024),
      .WIDTH(80)
  ) u_2copy_both_1024x80 (
      .i_clk(clk),
      .o_done(done[12]),
      .o_errors(errors[12]),
      .o_checks(checks[12])
  );

  // Two rows of a folded tagged table on two 256x256 macros
  lk_ram_2copy_check #(
      .DEPTH(512),
      .WIDTH(150),
      .MACRO_CHARGE_BITS(16384)
  ) u_2copy_wide_512x150 (
      .i_clk(clk),
      .o_done(done[13]),
      .o_errors(errors[13]),
      .o_checks(checks[13])
  );

  // Register-file cases: flops, and each macro shape in width, depth and padded depth
  lk_rf_1r1w_check #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_rf_flops_32x64 (
      .i_clk(clk),
      .o_done(done[14]),
      .o_errors(errors[14]),
      .o_checks(checks[14])
  );

  lk_rf_1r1w_check #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_rf_width_32x200 (
      .i_clk(clk),
      .o_done(done[15]),
      .o_errors(errors[15]),
      .o_checks(checks[15])
  );

  lk_rf_1r1w_check #(
      .DEPTH(64),
      .WIDTH(298)
  ) u_rf_width_64x298 (
      .i_clk(clk),
      .o_done(done[16]),
      .o_errors(errors[16]),
      .o_checks(checks[16])
  );

  lk_rf_1r1w_check #(
      .DEPTH(256),
      .WIDTH(100)
  ) u_rf_both_256x100 (
      .i_clk(clk),
      .o_done(done[17]),
      .o_errors(errors[17]),
      .o_checks(checks[17])
  );

  lk_rf_1r1w_check #(
      .DEPTH(100),
      .WIDTH(70)
  ) u_rf_pad_100x70 (
      .i_clk(clk),
      .o_done(done[18]),
      .o_errors(errors[18]),
      .o_checks(checks[18])
  );

  // Buffered two-copy cases: flops, a base row and a folded tagged row as the direction tables
  // have them, and a target-array way with two entries
  lk_ram_2copy_wbuf_check #(
      .DEPTH(16),
      .WIDTH(8),
      .ENTRIES(4)
  ) u_wbuf_flops_16x8 (
      .i_clk(clk),
      .o_done(done[19]),
      .o_errors(errors[19]),
      .o_checks(checks[19])
  );

  lk_ram_2copy_wbuf_check #(
      .DEPTH(512),
      .WIDTH(150),
      .ENTRIES(4),
      .MACRO_CHARGE_BITS(16384)
  ) u_wbuf_wide_512x150 (
      .i_clk(clk),
      .o_done(done[20]),
      .o_errors(errors[20]),
      .o_checks(checks[20])
  );

  lk_ram_2copy_wbuf_check #(
      .DEPTH(1024),
      .WIDTH(80),
      .ENTRIES(2)
  ) u_wbuf_both_1024x80 (
      .i_clk(clk),
      .o_done(done[21]),
      .o_errors(errors[21]),
      .o_checks(checks[21])
  );

  // Shapes the wide cases must reach: a different pick would test another tiling
  task automatic check_shape(input string name, input int shape, input int expected);
    if (shape != expected) begin
      $error("%s: macro shape %0d, expected %0d", name, shape, expected);
    end
  endtask

  initial begin
    check_shape("2copy 512x150", u_2copy_wide_512x150.u_dut.g_copy[0].u_ram.g_macros.SHAPE, 2);
    check_shape("rf 32x200", u_rf_width_32x200.u_dut.g_macros.SHAPE, 1);
    check_shape("rf 64x298", u_rf_width_64x298.u_dut.g_macros.SHAPE, 2);
    check_shape("rf 256x100", u_rf_both_256x100.u_dut.g_macros.SHAPE, 0);
    check_shape("rf 100x70", u_rf_pad_100x70.u_dut.g_macros.SHAPE, 0);
  end

  // Results
  initial begin
    automatic int passed = 0;
    automatic int failed = 0;
    automatic int cycles = 0;

    while (done !== '1 && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (done !== '1) begin
      $error("watchdog: cases not finished after %0d cycles (done %b)", cycles, done);
    end

    for (int index = 0; index < CASES; index++) begin
      if (done[index] !== 1'b1 || errors[index] != 0 || checks[index] < MIN_CHECKS) begin
        failed++;
        $error("case %0d failed: %0d errors in %0d checks", index, errors[index], checks[index]);
      end else begin
        passed++;
        $display("case %0d passed: %0d checks", index, checks[index]);
      end
    end

    $display("tb_lk_ram: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
