// AXI memory model against the ELF file it was built from

module tb_lk_axi_mem_bfm;
  import lk_pkg::*;

  localparam int L2_LAT = 7;
  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int REQUESTS_PER_PHASE = 300;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int IDS = 1 << AXI_ID_W;
  localparam int LINE_BYTES = 64;
  localparam longint unsigned LINE_STEP = 64'(LINE_BYTES);
  localparam longint unsigned LINE_MASK = LINE_STEP - 1;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PT_LOAD = 1;
  localparam longint unsigned MEM_BASE = 64'h8000_0000;
  localparam longint unsigned MEM_END = 64'h8040_0000;
  localparam longint unsigned OUTSIDE_LINE = 64'h1000_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Fewer would mean the traffic went wrong, not that the model is right
  localparam int MIN_BEATS = 1500;

  logic clk;
  logic rst_n;
  logic arvalid;
  logic arready;
  axi_ar_t ar;
  logic rvalid;
  logic rready;
  axi_r_t r;

  lk_axi_mem_bfm #(
      .L2_LAT(L2_LAT),
      .SEED(5),
      .AR_STALL_PCT(20),
      .R_GAP_PCT(10)
  ) u_bfm (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_ar(ar),
      .o_rvalid(rvalid),
      .i_rready(rready),
      .o_r(r)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // Expected bytes, taken from the ELF program headers
  logic [7:0] elf_bytes[$];
  logic [7:0] image[longint unsigned];
  longint unsigned lines[$];
  longint unsigned error_line;

  typedef struct {
    bit              valid;
    longint unsigned addr;
    longint unsigned accepted;
    int              beats;
    int              slverr_beats;
    bit              expect_slverr;
  } request_t;

  request_t outstanding[IDS];
  longint unsigned cycle;
  int errors;
  int beats_checked;
  int bursts_done;
  int min_latency;
  int issued;

  function automatic longint unsigned little_endian(int at, int count);
    longint unsigned value;
    value = 0;
    for (int i = count - 1; i >= 0; i--) value = (value << 8) | longint'(elf_bytes[at+i]);
    return value;
  endfunction

  task automatic read_elf(string path);
    int fd;
    int c;
    int phoff;
    int phentsize;
    int phnum;

    fd = $fopen(path, "rb");
    if (fd == 0) $fatal(1, "cannot open ELF %s", path);
    for (c = $fgetc(fd); c != -1; c = $fgetc(fd)) elf_bytes.push_back(8'(c));
    $fclose(fd);
    if (elf_bytes.size() < 64 || little_endian(0, 4) != 64'h464c457f)
      $fatal(1, "%s is not ELF", path);

    phoff = int'(little_endian(32, 8));
    phentsize = int'(little_endian(54, 2));
    phnum = int'(little_endian(56, 2));
    for (int p = 0; p < phnum; p++) begin
      int at;
      int offset;
      longint unsigned paddr;
      int filesz;
      longint unsigned memsz;
      at = phoff + p * phentsize;
      if (little_endian(at, 4) != 64'(PT_LOAD)) continue;
      offset = int'(little_endian(at + 8, 8));
      paddr  = little_endian(at + 24, 8);
      filesz = int'(little_endian(at + 32, 8));
      memsz  = little_endian(at + 40, 8);
      for (int i = 0; i < int'(memsz); i++) begin
        logic [7:0] value;
        value = i < filesz ? elf_bytes[offset+i] : 8'h00;
        image[paddr+longint'(i)] = value;
      end
      for (
          longint unsigned line = paddr & ~LINE_MASK; line < paddr + memsz; line += LINE_STEP
      ) begin
        lines.push_back(line);
      end
    end
    if (lines.size() == 0) $fatal(1, "%s has no loadable segment", path);
  endtask

  function automatic logic [7:0] expected_byte(longint unsigned addr);
    return image.exists(addr) ? image[addr] : 8'h00;
  endfunction

  function automatic bit line_busy(longint unsigned line);
    foreach (outstanding[i]) begin
      if (outstanding[i].valid && outstanding[i].addr == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic pick_free_id(output bit found, output logic [AXI_ID_W-1:0] id);
    int count;
    int skip;
    count = 0;
    foreach (outstanding[i]) count += int'(!outstanding[i].valid);
    found = count > 0;
    id = '0;
    if (!found) return;
    skip = $urandom_range(count - 1);
    foreach (outstanding[i]) begin
      if (!outstanding[i].valid) begin
        if (skip == 0) id = AXI_ID_W'(i);
        skip--;
      end
    end
  endtask

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic check_beat(axi_r_t beat);
    int id;
    longint unsigned addr;
    logic [AXI_DATA_W-1:0] expected;
    bit outside;

    id = int'(beat.id);
    if (!outstanding[id].valid) begin
      fail($sformatf("beat for ID %0d with nothing outstanding", id));
      return;
    end
    if (outstanding[id].beats == 0) begin
      int latency;
      latency = int'(cycle - outstanding[id].accepted);
      if (latency < L2_LAT)
        fail($sformatf("first beat after %0d cycles, L2_LAT is %0d", latency, L2_LAT));
      if (latency < min_latency) min_latency = latency;
    end

    addr = outstanding[id].addr + longint'(BEAT_BYTES * outstanding[id].beats);
    outside = addr < MEM_BASE || addr >= MEM_END;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      expected[8*b+:8] = outside ? 8'h00 : expected_byte(addr + longint'(b));
    end
    if (beat.data !== expected)
      fail($sformatf(
           "ID %0d beat %0d at %h: data %h, expected %h",
           id,
           outstanding[id].beats,
           addr,
           beat.data,
           expected
           ));
    if (beat.last !== (outstanding[id].beats == AXI_BEATS - 1))
      fail($sformatf("ID %0d beat %0d: last %b", id, outstanding[id].beats, beat.last));

    if (outside) begin
      if (beat.resp !== RESP_DECERR)
        fail($sformatf("line %h outside memory: resp %b", addr, beat.resp));
    end else if (beat.resp === RESP_SLVERR) begin
      outstanding[id].slverr_beats++;
    end else if (beat.resp !== RESP_OKAY) begin
      fail($sformatf("ID %0d at %h: resp %b", id, addr, beat.resp));
    end
    beats_checked++;

    outstanding[id].beats++;
    if (outstanding[id].beats == AXI_BEATS) begin
      if (!outside && outstanding[id].slverr_beats != int'(outstanding[id].expect_slverr))
        fail($sformatf(
             "line %h: %0d SLVERR beats, expected %0d",
             outstanding[id].addr,
             outstanding[id].slverr_beats,
             outstanding[id].expect_slverr
             ));
      outstanding[id].valid = 1'b0;
      bursts_done++;
    end
  endtask

  // Picks a line: mostly image lines, some with errors and some outside memory
  task automatic next_request(output axi_ar_t request, output bit expect_slverr,
                              output bit one_shot);
    int kind;
    longint unsigned line;
    kind = $urandom_range(99);
    if (kind < 5) line = error_line;
    else if (kind < 10) line = OUTSIDE_LINE + LINE_BYTES * longint'($urandom_range(15));
    else line = lines[$urandom_range(lines.size()-1)];
    one_shot = kind >= 10 && kind < 15 && line != error_line;
    expect_slverr = line == error_line || one_shot;
    request = '0;
    request.addr = AXI_ADDR_W'(line);
    request.len = 8'(AXI_BEATS - 1);
    request.size = 3'd4;
    request.burst = 2'b01;
  endtask

  // Runs until count more bursts have been issued, with random rready
  task automatic traffic(int count);
    int target;
    bit held_slverr;
    target = issued + count;
    while (issued < target || arvalid) begin
      @(posedge clk);
      cycle++;
      if (rvalid && rready) check_beat(r);
      if (arvalid && arready) begin
        logic [AXI_ID_W-1:0] id;
        id = ar.id;
        outstanding[id].valid = 1'b1;
        outstanding[id].addr = longint'(ar.addr);
        outstanding[id].accepted = cycle;
        outstanding[id].beats = 0;
        outstanding[id].slverr_beats = 0;
        outstanding[id].expect_slverr = held_slverr;
        issued++;
        arvalid <= 1'b0;
      end else if (!arvalid && issued < target) begin
        logic [AXI_ID_W-1:0] id;
        bit found;
        axi_ar_t request;
        bit slverr;
        bit one_shot;
        pick_free_id(found, id);
        if (found && $urandom_range(3) != 0) begin
          next_request(request, slverr, one_shot);
          if (!line_busy(longint'(request.addr))) begin
            if (one_shot) u_bfm.inject_error(longint'(request.addr));
            request.id = id;
            ar <= request;
            arvalid <= 1'b1;
            held_slverr = slverr;
          end
        end
      end
      rready <= $urandom_range(4) != 0;
    end
  endtask

  task automatic drain();
    bit busy;
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      cycle++;
      if (rvalid && rready) check_beat(r);
      rready <= 1'b1;
      busy = 1'b0;
      foreach (outstanding[i]) busy |= outstanding[i].valid;
    end
  endtask

  initial begin
    string elf_path;
    string patch;
    int in_flight;

    errors = 0;
    beats_checked = 0;
    bursts_done = 0;
    issued = 0;
    cycle = 0;
    min_latency = WATCHDOG_CYCLES;
    foreach (outstanding[i]) outstanding[i].valid = 1'b0;
    if (!$value$plusargs("ELF=%s", elf_path)) $fatal(1, "+ELF=<kernel ELF> is required");
    if (!$value$plusargs("AXI_ERR=%h", error_line)) $fatal(1, "+AXI_ERR=<one line> is required");
    read_elf(elf_path);

    rst_n = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    ar = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    traffic(REQUESTS_PER_PHASE);

    // Reset with bursts in flight: the model must drop them and start clean
    @(posedge clk);
    if (rvalid && rready) check_beat(r);
    in_flight = 0;
    foreach (outstanding[i]) in_flight += int'(outstanding[i].valid);
    if (in_flight == 0) fail("no burst in flight at the mid-traffic reset");
    rst_n   <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    foreach (outstanding[i]) outstanding[i].valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (rvalid) fail("rvalid in the first cycle after reset");
    cycle++;

    traffic(REQUESTS_PER_PHASE);
    drain();

    // P-line patch, odd address and length included
    patch = "P 0000000080000103 deadbeef01";
    u_bfm.apply_patch(patch);
    image[64'h8000_0103] = 8'hde;
    image[64'h8000_0104] = 8'had;
    image[64'h8000_0105] = 8'hbe;
    image[64'h8000_0106] = 8'hef;
    image[64'h8000_0107] = 8'h01;
    begin
      axi_ar_t request;
      request = '0;
      request.addr = AXI_ADDR_W'(64'h8000_0100);
      request.len = 8'(AXI_BEATS - 1);
      request.size = 3'd4;
      request.burst = 2'b01;
      ar <= request;
      arvalid <= 1'b1;
      do begin
        @(posedge clk);
        cycle++;
      end while (!arready);
      outstanding[0].valid = 1'b1;
      outstanding[0].addr = 64'h8000_0100;
      outstanding[0].accepted = cycle;
      outstanding[0].beats = 0;
      outstanding[0].slverr_beats = 0;
      outstanding[0].expect_slverr = 1'b0;
      arvalid <= 1'b0;
      drain();
    end

    if (beats_checked < MIN_BEATS) fail($sformatf("only %0d beats checked", beats_checked));
    if (u_bfm.reordered == 0) fail("no burst answered out of order");
    if (u_bfm.interleaved == 0) fail("no interleaved beats");
    if (u_bfm.max_outstanding < 4)
      fail($sformatf("at most %0d bursts outstanding", u_bfm.max_outstanding));
    if (min_latency != L2_LAT)
      fail($sformatf("shortest latency %0d, L2_LAT is %0d", min_latency, L2_LAT));
    $display(
        "tb_lk_axi_mem_bfm: %0d bursts, %0d beats checked, %0d reordered, %0d interleaved, %0d errors",
        bursts_done, beats_checked, u_bfm.reordered, u_bfm.interleaved, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_lk_axi_mem_bfm: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
