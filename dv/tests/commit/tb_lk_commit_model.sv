// Committed-path model of the top-level testbench against hand-worked cases of the History and
// Return stack rules

module tb_lk_commit_model;
  import lk_pkg::*;
  import lk_tb_pkg::*;

  localparam logic [4:0] RA = 5'd1;
  localparam logic [4:0] T0 = 5'd5;
  localparam logic [4:0] T1 = 5'd6;

  lk_commit_model model;
  int errors = 0;
  int checks = 0;

  function automatic logic [31:0] jal(logic [4:0] rd, logic [63:0] pc, logic [63:0] target);
    logic [20:0] offset;
    offset = 21'(target - pc);
    return {offset[20], offset[10:1], offset[11], offset[19:12], rd, 7'h6f};
  endfunction

  function automatic logic [31:0] jalr(logic [4:0] rd, logic [4:0] rs1);
    return {12'd0, rs1, 3'b000, rd, 7'h67};
  endfunction

  function automatic logic [31:0] beq(logic [12:0] offset);
    return {offset[12], offset[10:5], 5'd0, 5'd0, 3'b000, offset[4:1], offset[11], 7'h63};
  endfunction

  function automatic logic [31:0] c_jr(logic [4:0] rs1);
    return {16'h0, 16'h8002 | (16'(rs1) << 7)};
  endfunction

  function automatic logic [31:0] c_jalr(logic [4:0] rs1);
    return {16'h0, 16'h9002 | (16'(rs1) << 7)};
  endfunction

  function automatic logic [31:0] c_j(logic [11:0] offset);
    return {
      16'h0,
      3'b101,
      offset[11],
      offset[4],
      offset[9:8],
      offset[10],
      offset[6],
      offset[7],
      offset[3:1],
      offset[5],
      2'b01
    };
  endfunction

  function automatic void expect_value(string what, logic [63:0] seen, logic [63:0] want);
    checks++;
    if (seen !== want) begin
      errors++;
      $error("%s: %h, expected %h", what, seen, want);
    end
  endfunction

  task automatic expect_stack(string step, int top, logic [63:0] entries[int]);
    commit_state_t s;
    s = model.state();
    expect_value({step, " stack pointer"}, 64'(s.top), 64'(top));
    foreach (entries[p])
      expect_value($sformatf("%s stack[%0d]", step, p), 64'(s.ras[p]), entries[p]);
  endtask

  initial begin
    logic [63:0] ret[int];
    logic [63:0] returns[$];
    model = new();

    // Reset values
    expect_stack("reset", 0, '{0: 64'h0, 1: 64'h0, 31: 64'h0});
    expect_value("reset history", 64'(model.ghist), 64'h0);

    // Three calls: jal ra, jalr ra with rs1 not a link, jal t0
    model.commit(64'h8000_0100, jal(RA, 64'h8000_0100, 64'h8000_1234), 64'h8000_1234);
    model.commit(64'h8000_1240, jalr(RA, T1), 64'h8000_2468);
    model.commit(64'h8000_2470, jal(T0, 64'h8000_2470, 64'h8000_a9be), 64'h8000_a9be);
    expect_stack("three calls", 3, '{1: 64'h8000_0104, 2: 64'h8000_1244, 3: 64'h8000_2474});
    expect_value("three calls history", 64'(model.ghist[3:0]), 64'b0111);
    expect_value("three calls pointer", 64'(model.ptr), 64'd3);
    expect_value("three calls phist", 64'(model.phist), 64'h23);
    expect_value("three calls ipath", 64'(model.ipath), 64'h8b);

    // Not-taken conditional: a 0, no path bits
    model.commit(64'h8000_a9be, beq(13'h40), 64'h8000_a9c2);
    expect_value("not taken history", 64'(model.ghist[4:0]), 64'b01110);
    expect_value("not taken pointer", 64'(model.ptr), 64'd4);
    expect_value("not taken phist", 64'(model.phist), 64'h23);
    expect_value("not taken ipath", 64'(model.ipath), 64'h8b);

    // Return, as in the specification's example: pointer 2, three addresses kept
    model.commit(64'h8000_a9c2, c_jr(RA), 64'h8000_2474);
    expect_stack("return", 2, '{1: 64'h8000_0104, 2: 64'h8000_1244, 3: 64'h8000_2474});
    expect_value("return history", 64'(model.ghist[4:0]), 64'b11101);
    expect_value("return phist", 64'(model.phist), 64'h8e);
    expect_value("return ipath", 64'(model.ipath), 64'h13e);

    // Pop then push (c.jalr t0), then no action (jalr x0 through t1), then jalr ra, 0(ra)
    model.commit(64'h8000_2474, c_jalr(T0), 64'h8000_0500);
    expect_stack("pop then push", 2, '{1: 64'h8000_0104, 2: 64'h8000_2476, 3: 64'h8000_2474});
    model.commit(64'h8000_0500, jalr(5'd0, T1), 64'h8000_0600);
    expect_stack("jump", 2, '{2: 64'h8000_2476});
    model.commit(64'h8000_0600, jalr(RA, RA), 64'h8000_0700);
    expect_stack("jalr ra through ra", 3, '{2: 64'h8000_2476, 3: 64'h8000_0604});
    model.commit(64'h8000_0700, c_j(12'h020), 64'h8000_0720);
    expect_stack("c.j", 3, '{3: 64'h8000_0604});
    expect_value("nine transfers pointer", 64'(model.ptr), 64'd9);
    expect_value("nine transfers history", 64'(model.ghist[8:0]), 64'b111011111);

    // 33 nested calls: the 33rd overwrites the first, and the returns read it twice
    model.clear();
    for (int k = 1; k <= 33; k++) begin
      logic [63:0] pc;
      pc = 64'h8001_0000 + 64'(8 * k);
      model.commit(pc, jal(RA, pc, 64'h8002_0000), 64'h8002_0000);
      returns.push_back(pc + 4);
    end
    expect_stack("33 calls", 1, '{0: returns[31], 1: returns[32], 2: returns[1]});
    for (int k = 33; k >= 1; k--) begin
      logic [63:0] want;
      want = k >= 2 ? returns[k-1] : returns[32];
      expect_value($sformatf("return %0d reads", 34 - k), 64'(model.ras_entry(0)), want);
      model.commit(64'h8002_0000, c_jr(RA), want);
    end
    expect_stack("33 returns", 0, '{1: returns[32]});
    expect_value("66 transfers pointer", 64'(model.ptr), 64'd66);

    // Pointer modulo 512
    for (int k = 0; k < 600; k++) model.commit(64'h8000_0000, beq(13'h40), 64'h8000_0004);
    expect_value("666 bits pointer", 64'(model.ptr), 64'd154);

    // A return with nothing pushed wraps the pointer and reads zero
    model.clear();
    model.commit(64'h8000_0000, c_jr(RA), 64'h0);
    expect_stack("empty return", 31, '{31: 64'h0, 0: 64'h0});

    if (checks < 40) begin
      errors++;
      $error("only %0d checks made", checks);
    end
    if (errors == 0) $display("tb_lk_commit_model: PASS %0d checks", checks);
    else $fatal(1, "tb_lk_commit_model: FAIL %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
