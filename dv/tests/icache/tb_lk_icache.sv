// Unit testbench of lk_icache, one case per +TEST=NAME

module tb_lk_icache;
  import lk_pkg::*;
  import tb_lk_icache_pkg::*;

  bind lk_icache lk_icache_arrays u_tb_arrays ();

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 6;
  localparam int STALL_LIMIT = 5000;
  localparam int MAX_CYCLES = 2_000_000;
  localparam int MAX_REPORTS = 40;

  // Page plan
  localparam logic [VPN_W-1:0] MAIN_VPN = 27'h001_0000;
  localparam logic [VPN_W-1:0] SYN_VPN = 27'h002_0000;
  localparam logic [VPN_W-1:0] MISS_VPN = 27'h003_0000;
  localparam logic [VPN_W-1:0] FAULT_VPN = 27'h003_1000;
  localparam int MAIN_PAGES = 24;
  localparam int HI_PAGES = 2;
  localparam int MISS_PAGES = 4;
  localparam int FAULT_PAGES = 3;
  localparam logic [PPN_W-1:0] MAIN_PPN = 44'h8_0000;
  localparam logic [PPN_W-1:0] HI_PPN = 44'hA_0000;
  localparam logic [PPN_W-1:0] SYN_PPN = 44'h9_0000;
  localparam logic [PPN_W-1:0] MISS_PPN = 44'h9_8000;
  localparam logic [PPN_W-1:0] FAULT_PPN = 44'h9_9000;

  typedef struct {
    logic [FTQ_ENTRY_W-1:0] entry;
    logic [1:0] blk_valid;
    pc_t start[2];
  } pair_t;

  typedef struct {
    bit valid;
    rd_src_e src;
    rd_kind_e kind;
    pc_t pc;
    logic [FTQ_ENTRY_W-1:0] entry;
    bit bad;
  } redirect_req_t;

  logic clk;
  logic rst_n = 1'b0;
  redirect_t redirect = '0;
  restart_t restart = '0;
  fetch_req_t fetch_req = '0;
  logic fetch_ready;
  probe_t probe = '0;
  logic probe_ready;
  tlb_lookup_t [ITLB_PORTS-1:0] tlb_lookup;
  tlb_result_t [ITLB_PORTS-1:0] tlb_result;
  tlb_miss_t tlb_miss;
  logic tlb_miss_ready;
  fetch_block_t [1:0] block;
  ftq_idx_t [1:0] next_ftq;
  logic block_ready = 1'b0;
  logic axi_arvalid;
  logic axi_arready;
  axi_ar_t axi_ar;
  logic axi_rvalid;
  logic axi_rready;
  axi_r_t axi_r;
  logic ev_miss;
  logic ev_conflict;
  logic ev_parity;

  // Stimulus queues and requests from the test tasks
  pair_t pair_q[$];
  pc_t probe_q[$];
  redirect_req_t redirect_req = '{
      valid: 1'b0,
      src: SRC_BE,
      kind: RD_BRANCH,
      pc: '0,
      entry: '0,
      bad: 1'b0
  };
  redirect_req_t fire_rd = '{
      valid: 1'b0,
      src: SRC_BE,
      kind: RD_BRANCH,
      pc: '0,
      entry: '0,
      bad: 1'b0
  };
  bit fire_armed = 1'b0;
  int reset_count = RESET_CYCLES;
  logic [FTQ_ENTRY_W-1:0] next_entry = '0;
  int block_ready_pct = 100;
  int fetch_gap_pct = 0;
  int probe_gap_pct = 0;

  // Expected stream and counts
  pair_t exp_q[$];
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int errors = 0;
  int pairs_checked = 0;
  int blocks_checked = 0;
  int data_slots = 0;
  int tlb_fault_slots = 0;
  int axi_fault_slots = 0;
  // Halfwords a valid block must hand over as zero, by cause
  int zero_tlb_slots = 0;
  int zero_axi_slots = 0;
  int zero_end_slots = 0;
  int conflict_pairs = 0;
  int redirects = 0;
  int fences = 0;
  int probes_taken = 0;
  int ev_miss_count = 0;
  int ev_conflict_count = 0;
  int ev_parity_count = 0;
  int resets = 0;
  int fill_read_meets = 0;
  int fault_page_ars = 0;
  int redirect_on_last = 0;
  int fence_on_last = 0;
  int parity_expected = 0;
  int parity_flips = 0;
  int parity_checks = 0;
  int placement_checks = 0;
  int next_checks = 0;
  bit next_armed = 1'b0;
  ftq_idx_t [1:0] next_seen;
  int parity_every = 0;
  bit parity_free = 1'b0;
  pc_t last_start = '0;
  string test_name;

  // Cycles at which pairs were taken and delivered, while the rate case records
  bit rate_record = 1'b0;
  longint unsigned taken_at[$];
  longint unsigned delivered_at[$];
  int delivered_halves[$];

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  lk_icache u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_redirect(redirect),
      .i_restart(restart),
      .i_fetch_req(fetch_req),
      .o_fetch_ready(fetch_ready),
      .i_probe(probe),
      .o_probe_ready(probe_ready),
      .o_tlb_lookup(tlb_lookup),
      .i_tlb_result(tlb_result),
      .o_tlb_miss(tlb_miss),
      .i_tlb_miss_ready(tlb_miss_ready),
      .o_block(block),
      .o_next_ftq(next_ftq),
      .i_block_ready(block_ready),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_ar(axi_ar),
      .i_axi_rvalid(axi_rvalid),
      .o_axi_rready(axi_rready),
      .i_axi_r(axi_r),
      .o_ev_miss(ev_miss),
      .o_ev_conflict(ev_conflict),
      .o_ev_parity(ev_parity)
  );

  tb_lk_icache_tlb u_tlb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_lookup(tlb_lookup),
      .o_result(tlb_result),
      .i_miss(tlb_miss),
      .o_miss_ready(tlb_miss_ready)
  );

  tb_lk_icache_axi u_axi (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_ar(axi_ar),
      .o_rvalid(axi_rvalid),
      .i_rready(axi_rready),
      .o_r(axi_r)
  );

  // Address helpers
  function automatic pc_t main_va(int page, int offset);
    return {1'b0, MAIN_VPN + VPN_W'(page), 12'(offset)};
  endfunction

  function automatic pc_t hi_va(int page, int offset);
    return {1'b1, MAIN_VPN + VPN_W'(page), 12'(offset)};
  endfunction

  function automatic pc_t syn_va(int page, int offset);
    return {1'b0, SYN_VPN + VPN_W'(page), 12'(offset)};
  endfunction

  function automatic pc_t miss_va(int page, int offset);
    return {1'b0, MISS_VPN + VPN_W'(page), 12'(offset)};
  endfunction

  function automatic pc_t fault_va(int page, int offset);
    return {1'b0, FAULT_VPN + VPN_W'(page), 12'(offset)};
  endfunction

  function automatic pline_t line_of(pc_t va);
    return pline_of(phys_of(va));
  endfunction

  function automatic int ars(pc_t va);
    return u_axi.ar_count_of(line_of(va));
  endfunction

  // Two different half-lines of one pair in one bank
  function automatic bit bank_conflict(pc_t first, pc_t second);
    logic [PC_W-6:0] halves[2][2];
    int count[2];
    pc_t starts[2];
    starts = '{first, second};
    for (int k = 0; k < 2; k++) begin
      halves[k][0] = starts[k][PC_W-1:5];
      halves[k][1] = halves[k][0] + 1;
      count[k] = (starts[k][4:0] == 0 || nslots_of(starts[k]) <= 16 - int'(starts[k][4:1])) ? 1 : 2;
    end
    for (int a = 0; a < count[0]; a++) begin
      for (int b = 0; b < count[1]; b++) begin
        if (halves[0][a] != halves[1][b] && halves[0][a][2:0] == halves[1][b][2:0]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void report(string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s: cycle %0d: %s", test_name, cycle, text);
  endfunction

  // Compare one delivered block with the memory model
  function automatic void check_block(int k, pair_t expected);
    fetch_block_t got;
    pc_t pc;
    fault_e want_fault;
    logic [PADDR_W-1:0] pa;
    logic [15:0] want;
    int slots;
    int bad_slots;
    int first_bad;
    int age;
    string first_text;
    bad_slots = 0;
    got = block[k];
    if (got.ftq.entry != expected.entry || got.ftq.pos != 1'(k)) begin
      report($sformatf(
             "block %0d ftq %0d.%0d, expected %0d.%0d",
             k,
             got.ftq.entry,
             got.ftq.pos,
             expected.entry,
             k
             ));
    end
    if (got.start != expected.start[k]) begin
      report($sformatf("block %0d start %h, expected %h", k, got.start, expected.start[k]));
      return;
    end
    blocks_checked++;
    slots = nslots_of(expected.start[k]);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ($isunknown(got.half[slot])) begin
        report(
            $sformatf(
            "block %0d start %h slot %0d half %h is not known", k, got.start, slot, got.half[slot]
            ));
        continue;
      end
      pc = expected.start[k] + PC_W'(2 * slot);
      if (page_fault_of(expected.start[k]) != FAULT_NONE) begin
        expect_zero(k, got, slot, "translation fault");
        zero_tlb_slots++;
        if (slot >= slots) continue;
      end else if (slot >= slots) begin
        expect_zero(k, got, slot, "past the end of the page");
        zero_end_slots++;
      end else if (is_bad_line(phys_of(pc))) begin
        expect_zero(k, got, slot, "AXI error");
        zero_axi_slots++;
      end
      if (got.half_valid[slot] != (slot < slots)) begin
        report($sformatf(
               "block %0d start %h slot %0d half_valid %0b, expected %0b",
               k,
               got.start,
               slot,
               got.half_valid[slot],
               slot < slots
               ));
      end
      if (slot >= slots) continue;
      pc = expected.start[k] + PC_W'(2 * slot);
      want_fault = page_fault_of(pc);
      pa = phys_of(pc);
      if (want_fault == FAULT_NONE && is_bad_line(pa)) want_fault = FAULT_ACCESS;
      if (got.fault[slot] != want_fault) begin
        report($sformatf(
               "block %0d start %h slot %0d fault %s, expected %s",
               k,
               got.start,
               slot,
               got.fault[slot].name(),
               want_fault.name()
               ));
        continue;
      end
      if (want_fault != FAULT_NONE) begin
        if (page_fault_of(pc) != FAULT_NONE) tlb_fault_slots++;
        else axi_fault_slots++;
        continue;
      end
      want = mem_half(pa, epoch);
      if (got.half[slot] != want) begin
        if (bad_slots == 0) begin
          first_bad = slot;
          age = -1;
          for (int older = 1; older < 64 && older < int'(epoch); older++) begin
            if (got.half[slot] == mem_half(pa, epoch - older)) begin
              age = older;
              break;
            end
          end
          first_text = $sformatf(
              "(pa %h) half %h, expected %h%s",
              pa,
              got.half[slot],
              want,
              age > 0 ? $sformatf(
                  ", memory as it was %0d fences ago", age
              ) : ""
          );
        end
        bad_slots++;
      end else begin
        data_slots++;
      end
    end
    if (bad_slots > 0) begin
      report($sformatf(
             "block %0d start %h: %0d slots with wrong data, first slot %0d %s",
             k,
             got.start,
             bad_slots,
             first_bad,
             first_text
             ));
    end
  endfunction

  // Halfwords of a valid block that the cache did not read are handed over as zero
  function automatic void expect_zero(int k, fetch_block_t got, int slot, string cause);
    if (got.half[slot] != 16'h0) begin
      report($sformatf(
             "block %0d start %h slot %0d half %h, expected zero (%s)",
             k,
             got.start,
             slot,
             got.half[slot],
             cause
             ));
    end
  endfunction

  function automatic void check_pair();
    pair_t expected;
    if (exp_q.size() == 0) begin
      report($sformatf(
             "pair delivered with none expected (block 0 valid %0b start %h)",
             block[0].valid,
             block[0].start
             ));
      return;
    end
    expected = exp_q.pop_front();
    pairs_checked++;
    last_start = expected.start[0];
    for (int k = 0; k < 2; k++) begin
      if (block[k].valid != expected.blk_valid[k]) begin
        report($sformatf(
               "block %0d valid %0b, expected %0b (start %h)",
               k,
               block[k].valid,
               expected.blk_valid[k],
               expected.start[k]
               ));
      end else if (block[k].valid) begin
        check_block(k, expected);
      end
    end
  endfunction

  function automatic redirect_t make_redirect(redirect_req_t request);
    redirect_t value;
    value = '0;
    value.valid = 1'b1;
    value.src = request.src;
    value.kind = request.kind;
    value.ftq = '{entry: request.entry - 1'b1, pos: 1'b0};
    value.target = {{(XLEN - PC_W) {1'b0}}, request.pc};
    value.priv = PRIV_M;
    return value;
  endfunction

  function automatic restart_t make_restart(redirect_req_t request);
    restart_t value;
    value = '0;
    value.valid = 1'b1;
    value.pc = request.pc;
    value.ftq = '{entry: request.entry, pos: 1'b0};
    value.bad = request.bad;
    value.bad_pc = {{(XLEN - PC_W) {request.pc[PC_W-1]}}, request.pc};
    value.bad_cause = CAUSE_FETCH_ACCESS;
    return value;
  endfunction

  // Edge process: delivery, expected stream, then the drive of the next cycle. Test tasks
  // run at the falling edge and only fill queues and requests, so they never race it.
  always @(posedge clk) begin
    bit drive_redirect;
    redirect_req_t request;
    cycle <= cycle + 1;

    if (!rst_n) begin
      exp_q.delete();
      last_progress <= cycle;
    end else begin
      if (ev_miss) ev_miss_count++;
      if (ev_conflict) ev_conflict_count++;
      if (ev_parity) ev_parity_count++;
      if ($isunknown(ev_parity)) report("o_ev_parity unknown");

      if ((block[0].valid || block[1].valid) && block_ready) begin
        if (rate_record) begin
          delivered_at.push_back(cycle);
          delivered_halves.push_back((block[0].valid ? $countones(block[0].half_valid
                                     ) : 0) + (block[1].valid ? $countones(block[1].half_valid
                                     ) : 0));
        end
        check_pair();
        last_progress <= cycle;
      end

      // The indices shown behind a pair as it leaves are those of a pair presented in the next
      // cycle. An entry allocated as the pair leaves cannot be ready by then.
      if (next_armed && block[0].valid) begin
        next_checks++;
        for (int k = 0; k < 2; k++) begin
          if (block[k].valid && (block[k].ftq != next_seen[k])) begin
            report($sformatf(
                   "block %0d names FTQ %0d.%0d, shown as next %0d.%0d",
                   k,
                   block[k].ftq.entry,
                   block[k].ftq.pos,
                   next_seen[k].entry,
                   next_seen[k].pos
                   ));
          end
        end
      end
      next_armed <= !redirect.valid && !restart.valid && block[0].valid && block_ready;
      next_seen  <= next_ftq;

      if (redirect.valid) begin
        exp_q.delete();
        if (restart.valid && !restart.bad) begin
          pc_t restart_pc;
          restart_pc = restart.pc;
          exp_q.push_back('{entry: restart.ftq.entry, blk_valid: 2'b01, start: '{restart_pc, '0}
                          });
        end
        last_progress <= cycle;
      end

      if (fetch_req.valid && fetch_ready) begin
        pair_t taken;
        if (rate_record) taken_at.push_back(cycle);
        taken = pair_q.pop_front();
        exp_q.push_back(taken);
        if (taken.blk_valid == 2'b11 && bank_conflict(taken.start[0], taken.start[1])) begin
          conflict_pairs++;
        end
      end

      if (probe.valid && probe_ready) begin
        void'(probe_q.pop_front());
        probes_taken++;
      end

      if (u_axi.rvalid_r && axi_rready && axi_r.last && exp_q.size() > 0 && fetch_req.valid) begin
        fill_read_meets++;
      end

      if (axi_rvalid && axi_rready && axi_r.last && redirect.valid) begin
        if (redirect.kind == RD_FENCE_I && redirect.src == SRC_BE) fence_on_last++;
        else redirect_on_last++;
      end

      if (exp_q.size() > 0 && cycle > last_progress + 64'(STALL_LIMIT)) begin
        errors++;
        $error("%s: cycle %0d: no pair delivered for %0d cycles with %0d expected", test_name,
               cycle, STALL_LIMIT, exp_q.size());
        finish();
      end
    end

    if (cycle > 64'(MAX_CYCLES)) begin
      errors++;
      $error("%s: watchdog at cycle %0d", test_name, cycle);
      finish();
    end

    // Next cycle
    if (reset_count > 0) begin
      reset_count <= reset_count - 1;
      rst_n <= 1'b0;
      redirect <= '0;
      restart <= '0;
      fetch_req <= '0;
      probe <= '0;
      block_ready <= 1'b0;
      fire_armed = 1'b0;
    end else if (!rst_n) begin
      // The cache is still in reset in the first cycle with rst_n high, so its inputs stay idle
      rst_n <= 1'b1;
    end else begin
      drive_redirect = 1'b0;
      if (fire_armed && u_axi.fire_plan) begin
        request = fire_rd;
        fire_armed = 1'b0;
        drive_redirect = 1'b1;
      end else if (redirect_req.valid) begin
        request = redirect_req;
        redirect_req.valid = 1'b0;
        drive_redirect = 1'b1;
      end

      if (drive_redirect) begin
        redirect <= make_redirect(request);
        restart <= make_restart(request);
        fetch_req <= '0;
        probe <= '0;
        pair_q.delete();
        probe_q.delete();
        block_ready <= 1'b0;
        redirects++;
        if (request.kind == RD_FENCE_I && request.src == SRC_BE) begin
          epoch <= epoch + 1;
          fences++;
        end
      end else begin
        redirect <= '0;
        restart <= '0;
        block_ready <= ($urandom % 100) < block_ready_pct;

        if (!(fetch_req.valid && !fetch_ready)) begin
          if (pair_q.size() > 0 && ($urandom % 100) >= fetch_gap_pct) begin
            fetch_req <= '{
                valid: 1'b1,
                entry: pair_q[0].entry,
                blk_valid: pair_q[0].blk_valid,
                start: {pair_q[0].start[1], pair_q[0].start[0]},
                first_pos: 1'b0
            };
          end else begin
            fetch_req <= '0;
          end
        end

        if (!(probe.valid && !probe_ready)) begin
          if (probe_q.size() > 0 && ($urandom % 100) >= probe_gap_pct) begin
            probe <= '{valid: 1'b1, line: probe_q[0][PC_W-1:LINE_OFF_W]};
          end else begin
            probe <= '0;
          end
        end
      end
    end
  end

  // Event trace for debugging a failing case
  bit trace = 1'b0;
  initial trace = $test$plusargs("TRACE");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (axi_arvalid && axi_arready)
        $display("%0d: AR id %0d addr %h", cycle, axi_ar.id, axi_ar.addr);
      if (axi_rvalid && axi_rready) begin
        $display("%0d: R id %0d resp %0d last %0b", cycle, axi_r.id, axi_r.resp, axi_r.last);
      end
      if (ev_miss) $display("%0d: miss event", cycle);
      if (fetch_req.valid && fetch_ready) begin
        $display("%0d: pair %0d %0b %h %h", cycle, fetch_req.entry, fetch_req.blk_valid,
                 fetch_req.start[0], fetch_req.start[1]);
      end
      if (redirect.valid)
        $display("%0d: redirect %s to %h", cycle, redirect.kind.name(), restart.pc);
      if ((block[0].valid || block[1].valid) && block_ready) begin
        $display("%0d: out %h %0b %h %0b", cycle, block[0].start, block[0].valid, block[1].start,
                 block[1].valid);
      end
      for (int port = 0; port < ITLB_PORTS; port++) begin
        if (tlb_lookup[port].valid) begin
          $display("%0d: lookup %0d %0b %h hit %0b", cycle, port, tlb_lookup[port].va_hi,
                   tlb_lookup[port].vpn, tlb_result[port].hit);
        end
      end
      if (tlb_miss.valid && tlb_miss_ready) $display("%0d: tlb miss %h", cycle, tlb_miss.vpn);
      if (probe.valid && probe_ready) $display("%0d: probe %h", cycle, probe.line);
    end
  end

  // AR to a page the stub faults
  always @(posedge clk) begin
    if (rst_n && axi_arvalid && axi_arready &&
        axi_ar.addr[PADDR_W-1:PAGE_OFF_W] >= FAULT_PPN[PADDR_W-PAGE_OFF_W-1:0] &&
        axi_ar.addr[PADDR_W-1:PAGE_OFF_W] < FAULT_PPN[PADDR_W-PAGE_OFF_W-1:0] + 44'(FAULT_PAGES)) begin
      fault_page_ars++;
    end
  end

  // Test tasks, all at the falling edge

  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic push_pair(pc_t first, pc_t second);
    pair_q.push_back('{entry: next_entry, blk_valid: 2'b11, start: '{first, second}});
    next_entry++;
  endtask

  task automatic push_block(pc_t first);
    pair_q.push_back('{entry: next_entry, blk_valid: 2'b01, start: '{first, '0}});
    next_entry++;
  endtask

  task automatic push_probe(pc_t va);
    probe_q.push_back(va);
  endtask

  function automatic redirect_req_t make_request(rd_src_e src, rd_kind_e kind, pc_t pc, bit bad);
    redirect_req_t request;
    request = '{valid: 1'b1, src: src, kind: kind, pc: pc, entry: next_entry, bad: bad};
    next_entry++;
    return request;
  endfunction

  task automatic do_redirect(rd_src_e src, rd_kind_e kind, pc_t pc, bit bad = 1'b0);
    while (redirect_req.valid) tick();
    redirect_req = make_request(src, kind, pc, bad);
    while (redirect_req.valid) tick();
    tick();
  endtask

  task automatic restart_at(pc_t pc);
    do_redirect(SRC_BE, RD_BRANCH, pc);
  endtask

  // Reset, with a restart in the first cycle after it
  task automatic do_reset(int cycles, pc_t pc, bit with_restart = 1'b1);
    pair_q.delete();
    probe_q.delete();
    reset_count = cycles;
    if (with_restart) redirect_req = make_request(SRC_BE, RD_BRANCH, pc, 1'b0);
    else push_block(pc);
    resets++;
    tick();
    while (reset_count > 0 || redirect_req.valid) tick();
    tick(2);
  endtask

  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while ((pair_q.size() > 0 || exp_q.size() > 0 || fetch_req.valid || redirect_req.valid ||
            fire_armed) && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) begin
      report($sformatf(
             "drain timed out with %0d queued and %0d expected", pair_q.size(), exp_q.size()));
    end
  endtask

  task automatic wait_axi_idle(int limit = 20000);
    int waited;
    waited = 0;
    while ((u_axi.bursts.size() > 0 || probe_q.size() > 0 || probe.valid) && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) report("AXI did not go idle");
  endtask

  task automatic settle();
    drain();
    wait_axi_idle();
    tick(20);
  endtask

  task automatic expect_count(string what, int got, int want);
    if (got != want) report($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  task automatic expect_at_least(string what, int got, int want);
    if (got < want) report($sformatf("%s: %0d, expected at least %0d", what, got, want));
  endtask

  task automatic axi_defaults();
    u_axi.ar_ready_pct = 80;
    u_axi.r_gap_pct = 20;
    u_axi.lat_min = 2;
    u_axi.lat_max = 20;
    u_axi.hold_r = 1'b0;
    u_axi.hold_last_valid = 1'b0;
    u_tlb.miss_ready_pct = 70;
    u_tlb.miss_delay_min = 5;
    u_tlb.miss_delay_max = 30;
    block_ready_pct = 100;
    fetch_gap_pct = 0;
    probe_gap_pct = 0;
  endtask

  // Fresh cache and a first block for every directed case
  task automatic begin_case(string name);
    test_name = name;
    $display("tb_lk_icache: case %s", name);
    axi_defaults();
    bad_line.delete();
    do_reset(RESET_CYCLES, main_va(0, 'h000));
    drain();
  endtask

  // Hold the last beat of the fill for va, then redirect in the cycle it is taken
  task automatic last_beat_redirect(pc_t va, rd_src_e src, rd_kind_e kind, pc_t target,
                                    output bit hit);
    int hits_before;
    int waited;
    u_axi.hold_last_line  = line_of(va);
    u_axi.hold_last_valid = 1'b1;
    push_block(va);
    waited = 0;
    while (!u_axi.held_ready() && waited < 2000) begin
      tick();
      waited++;
    end
    if (waited >= 2000) begin
      report($sformatf("fill of %h never reached its last beat", va));
      hit = 1'b0;
      u_axi.hold_last_valid = 1'b0;
      return;
    end
    hits_before = u_axi.held_hits;
    fire_rd = make_request(src, kind, target, 1'b0);
    fire_armed = 1'b1;
    u_axi.fire_req = 1'b1;
    waited = 0;
    while ((fire_armed || u_axi.held_presented) && waited < 2000) begin
      tick();
      waited++;
    end
    hit = u_axi.held_hits > hits_before;
    u_axi.hold_last_valid = 1'b0;
    tick();
  endtask

  // Directed cases

  task automatic case_hits_misses();
    int ar_before;
    int miss_before;
    pc_t blocks[$];
    begin_case("hits_misses");

    // One block, one line
    ar_before   = ars(main_va(1, 'h100));
    miss_before = ev_miss_count;
    push_block(main_va(1, 'h100));
    settle();
    expect_count("ARs for a one-line miss", ars(main_va(1, 'h100)) - ar_before, 1);
    expect_count("miss events for one missing block", ev_miss_count - miss_before, 1);

    // Misses across lines, at the page end and in the upper half
    blocks = '{
        main_va(1, 'h122),
        main_va(2, 'h7c6),
        main_va(2, 'hff0),
        main_va(2, 'hfe2),
        main_va(2, 'hffe),
        hi_va(1, 'h100),
        hi_va(0, 'h13a),
        main_va(0, 'h13a)
    };
    push_pair(blocks[0], blocks[1]);
    push_block(blocks[2]);
    push_pair(blocks[3], blocks[4]);
    push_pair(blocks[5], blocks[6]);
    push_block(blocks[7]);
    settle();
    expect_count("ARs for the upper-half page line", ars(hi_va(1, 'h100)), 1);

    // Hits only
    ar_before = u_axi.ar_count;
    miss_before = ev_miss_count;
    block_ready_pct = 60;
    for (int round = 0; round < 3; round++) begin
      foreach (blocks[index]) begin
        if (index % 2 == 0) push_block(blocks[index]);
        else push_pair(blocks[index], blocks[index-1]);
      end
      push_block(main_va(1, 'h100));
      push_block(main_va(1, 'h108));
    end
    settle();
    expect_count("ARs while every block hits", u_axi.ar_count - ar_before, 0);
    expect_count("miss events while every block hits", ev_miss_count - miss_before, 0);
  endtask

  task automatic case_bank_conflict();
    int ar_before;
    int conflicts_before;
    int events_before;
    pc_t firsts[$];
    pc_t seconds[$];
    begin_case("bank_conflict");
    conflicts_before = conflict_pairs;
    events_before = ev_conflict_count;
    firsts = '{
        main_va(3, 'h020),
        main_va(3, 'h030),
        main_va(3, 'h030),
        main_va(3, 'h040),
        main_va(3, 'h05e),
        main_va(3, 'h200),
        main_va(3, 'h3f0),
        main_va(4, 'hff0)
    };
    seconds = '{
        main_va(3, 'h120),
        main_va(3, 'h130),
        main_va(3, 'h032),
        main_va(3, 'h040),
        main_va(7, 'h05e),
        main_va(4, 'h200),
        main_va(5, 'h3f0),
        main_va(4, 'h0f0)
    };
    for (int index = 0; index < 40; index++) begin
      int page;
      int offset;
      page   = 3 + int'($urandom % 6);
      offset = int'($urandom % 'h800) & 'hffe;
      firsts.push_back(main_va(page, offset));
      seconds.push_back(main_va(3 + int'($urandom % 6), offset + 256 * int'(1 + $urandom % 7)));
    end

    // First pass misses, second hits
    for (int pass = 0; pass < 2; pass++) begin
      ar_before = u_axi.ar_count;
      foreach (firsts[index]) push_pair(firsts[index], seconds[index]);
      settle();
      if (pass == 1) expect_count("ARs on the hit pass", u_axi.ar_count - ar_before, 0);
    end
    block_ready_pct = 50;
    foreach (firsts[index]) push_pair(seconds[index], firsts[index]);
    settle();
    expect_at_least("pairs with a bank conflict", conflict_pairs - conflicts_before, 60);
    // Each such pair defers one half-line at least once when it enters F0
    expect_at_least("bank-conflict events", ev_conflict_count - events_before,
                    conflict_pairs - conflicts_before);
  endtask

  task automatic case_fill_collide();
    int meets_before;
    begin_case("fill_collide");
    meets_before = fill_read_meets;
    u_axi.lat_min = 1;
    u_axi.lat_max = 6;
    u_axi.r_gap_pct = 0;
    u_axi.ar_ready_pct = 100;

    // Warm lines whose half-lines sit in banks 2 and 3
    for (int page = 0; page < 12; page++) push_block(main_va(page, 'h040));
    settle();

    // Hits on those banks while fills for the same banks come back
    for (int round = 0; round < 12; round++) begin
      push_probe(main_va(12 + round, 'h140));
      for (int repeat_index = 0; repeat_index < 6; repeat_index++) begin
        push_pair(main_va((round + repeat_index) % 12, 'h040), main_va(
                  (round + repeat_index + 5) % 12, 'h048));
      end
      push_block(main_va(12 + round, 'h240));
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        push_pair(main_va((round + repeat_index + 3) % 12, 'h044), main_va(
                  (round + repeat_index + 7) % 12, 'h040));
      end
      tick(8);
    end
    settle();
    for (int round = 0; round < 12; round++) begin
      push_pair(main_va(12 + round, 'h140), main_va(12 + round, 'h240));
    end
    settle();
    expect_at_least("last beats taken while fetch traffic waited", fill_read_meets - meets_before,
                    6);
  endtask

  task automatic case_eight_fills();
    int ar_before;
    int line_before[4];
    int waited;
    begin_case("eight_fills");
    for (int line = 0; line < 4; line++) line_before[line] = ars(main_va(6, 'h040 * line));
    ar_before = u_axi.ar_count;
    u_axi.hold_r = 1'b1;
    for (int line = 0; line < 6; line++) push_probe(main_va(5, 'h040 * line));
    waited = 0;
    while (u_axi.ar_count - ar_before < 6 && waited < 400) begin
      tick();
      waited++;
    end
    expect_count("fills started by six probes", u_axi.ar_count - ar_before, 6);

    // Four more lines from one pair: two start, two wait
    push_pair(main_va(6, 'h030), main_va(6, 'h0b0));
    tick(300);
    expect_count("ARs with every fill buffer busy", u_axi.ar_count - ar_before, 8);
    expect_count("outstanding refills", u_axi.outstanding, 8);
    u_axi.hold_r = 1'b0;
    settle();
    expect_count("ARs after release", u_axi.ar_count - ar_before, 10);
    for (int line = 0; line < 4; line++) begin
      expect_count($sformatf("ARs for the pair's line %0d", line), ars(main_va(6, 'h040 * line)
                   ) - line_before[line], 1);
    end

    // Probed lines were installed
    ar_before = u_axi.ar_count;
    for (int line = 0; line < 6; line++) push_block(main_va(5, 'h040 * line + 4));
    settle();
    expect_count("ARs for probed lines", u_axi.ar_count - ar_before, 0);
    expect_count("most refills outstanding at once", u_axi.max_outstanding, 8);
  endtask

  task automatic case_same_line();
    int ar_before[pc_t];
    pc_t lines[$];
    begin_case("same_line");
    u_axi.lat_min = 30;
    u_axi.lat_max = 40;
    lines = '{
        main_va(8, 'h400),
        main_va(8, 'h480),
        main_va(8, 'h4c0),
        main_va(8, 'h500),
        syn_va(0, 'h600),
        main_va(9, 'h100)
    };
    foreach (lines[index]) ar_before[lines[index]] = ars(lines[index]);

    push_pair(main_va(8, 'h404), main_va(8, 'h410));
    push_block(main_va(8, 'h480));
    push_block(main_va(8, 'h49a));
    push_block(main_va(8, 'h4f0));
    push_block(main_va(8, 'h508));
    push_pair(syn_va(0, 'h600), syn_va(4, 'h608));
    push_probe(main_va(9, 'h100));
    tick(2);
    push_block(main_va(9, 'h100));
    settle();
    foreach (lines[index]) begin
      expect_count($sformatf("ARs for line of %h", lines[index]), ars(lines[index]
                   ) - ar_before[lines[index]], 1);
    end
  endtask

  task automatic case_synonym();
    int ar_before;
    begin_case("synonym");
    u_axi.lat_min = 40;
    u_axi.lat_max = 60;

    // Two aliases in one pair, then in two pairs
    ar_before = ars(syn_va(0, 'h700));
    push_pair(syn_va(0, 'h700), syn_va(1, 'h700));
    push_pair(syn_va(2, 'h740), syn_va(0, 'h744));
    settle();
    expect_count("ARs for a line fetched through two aliases", ars(syn_va(0, 'h700)) - ar_before,
                 2);
    expect_count("ARs for the second line", ars(syn_va(0, 'h740)), 2);

    // Both sets now hold the line, a third alias fills again
    ar_before = ars(syn_va(0, 'h700));
    push_pair(syn_va(1, 'h702), syn_va(0, 'h708));
    push_block(syn_va(2, 'h700));
    settle();
    expect_count("ARs for the third alias", ars(syn_va(0, 'h700)) - ar_before, 1);

    // The alias arrives while the first fill is out
    ar_before = ars(syn_va(0, 'h780));
    push_block(syn_va(0, 'h780));
    tick(10);
    push_block(syn_va(1, 'h790));
    push_block(syn_va(0, 'h784));
    settle();
    expect_count("ARs for the late alias", ars(syn_va(0, 'h780)) - ar_before, 2);
  endtask

  task automatic case_redirect_rlast();
    bit  hit;
    int  hits;
    pc_t target;
    int  ar_before;
    begin_case("redirect_rlast");
    target = main_va(0, 'h800);
    push_block(target);
    settle();
    hits = 0;
    for (int attempt = 0; attempt < 12 && hits < 4; attempt++) begin
      pc_t va;
      va = main_va(10, 'h040 * attempt + 2 * (attempt % 5));
      ar_before = ars(va);
      last_beat_redirect(va, attempt % 4 == 3 ? SRC_DEC : SRC_BE, RD_BRANCH, target, hit);
      if (hit) hits++;
      settle();
      push_block(va);
      push_pair(target, va + 'h10);
      settle();
      expect_count($sformatf("ARs for squashed fill of %h (last beat with redirect %0b)", va, hit),
                   ars(va) - ar_before, 1);
    end
    expect_at_least("redirects in the cycle of the last beat", hits, 3);
  endtask

  task automatic case_fence();
    bit hit;
    int hits;
    int ar_before[pc_t];
    pc_t lines[$];
    begin_case("fence");

    // Fence with four refills out and one line cached
    push_pair(main_va(11, 'h000), main_va(11, 'h040));
    settle();
    lines = '{
        main_va(11, 'h000),
        main_va(11, 'h040),
        main_va(12, 'h000),
        main_va(12, 'h040),
        main_va(12, 'h080),
        main_va(12, 'h0c0)
    };
    foreach (lines[index]) ar_before[lines[index]] = ars(lines[index]);
    u_axi.hold_r = 1'b1;
    push_pair(main_va(12, 'h030), main_va(12, 'h0b0));
    tick(60);
    expect_count("refills out at the fence", u_axi.outstanding, 4);
    do_redirect(SRC_BE, RD_FENCE_I, main_va(12, 'h030));
    push_pair(main_va(12, 'h0b0), main_va(11, 'h000));
    push_block(main_va(11, 'h040));
    tick(60);
    u_axi.hold_r = 1'b0;
    settle();
    foreach (lines[index]) begin
      expect_count($sformatf("ARs for line of %h across the fence", lines[index]), ars(lines[index]
                   ) - ar_before[lines[index]], index < 2 ? 1 : 2);
    end

    // Refills dropped by a fence and fetched only after they ended
    lines = '{main_va(12, 'hc00), main_va(12, 'hc40), main_va(12, 'hc80), main_va(12, 'hcc0)};
    foreach (lines[index]) ar_before[lines[index]] = ars(lines[index]);
    u_axi.hold_r = 1'b1;
    push_pair(lines[0] + 'h30, lines[2] + 'h30);
    tick(40);
    do_redirect(SRC_BE, RD_FENCE_I, main_va(0, 'h000));
    tick(20);
    u_axi.hold_r = 1'b0;
    settle();
    push_pair(lines[1] + 'h02, lines[3] + 'h04);
    push_pair(lines[0] + 'h08, lines[2] + 'h0a);
    settle();
    foreach (lines[index]) begin
      expect_count($sformatf("ARs for line of %h dropped by a fence, fetched later", lines[index]),
                   ars(lines[index]) - ar_before[lines[index]], 2);
    end

    // Lines installed by probes and by fetch, then a fence with nothing out
    lines = '{main_va(11, 'h400), main_va(11, 'h440), main_va(11, 'h480), main_va(11, 'h4c0)};
    push_probe(lines[0]);
    push_probe(lines[1]);
    push_pair(lines[2], lines[3]);
    settle();
    foreach (lines[index]) ar_before[lines[index]] = ars(lines[index]);
    do_redirect(SRC_BE, RD_FENCE_I, main_va(0, 'h000));
    push_pair(lines[0] + 'h12, lines[1] + 'h04);
    push_pair(lines[3] + 'h20, lines[2]);
    settle();
    foreach (lines[index]) begin
      expect_count($sformatf("ARs for line of %h cached before an idle fence", lines[index]), ars(
                   lines[index]) - ar_before[lines[index]], 1);
    end

    // Fence with every fill buffer busy, two cached lines and two waiting misses
    lines = '{main_va(11, 'h800), main_va(11, 'h840)};
    push_pair(lines[0], lines[1]);
    settle();
    foreach (lines[index]) ar_before[lines[index]] = ars(lines[index]);
    u_axi.hold_r = 1'b1;
    for (int line = 0; line < 6; line++) push_probe(main_va(12, 'h400 + 'h040 * line));
    push_pair(main_va(12, 'h830), main_va(12, 'h8b0));
    tick(100);
    expect_count("refills out before the fence", u_axi.outstanding, 8);
    do_redirect(SRC_BE, RD_FENCE_I, main_va(0, 'h000));
    push_pair(lines[0] + 'h08, lines[1] + 'h10);
    push_pair(main_va(12, 'h400), main_va(12, 'h440));
    tick(50);
    u_axi.hold_r = 1'b0;
    settle();
    foreach (lines[index]) begin
      expect_count($sformatf(
                   "ARs for line of %h cached before a fence with eight refills out", lines[index]),
                   ars(lines[index]) - ar_before[lines[index]], 1);
    end

    // Fence in the cycle of a last beat
    hits = 0;
    for (int attempt = 0; attempt < 10 && hits < 3; attempt++) begin
      pc_t va;
      int  ar_start;
      va = main_va(13, 'h040 * attempt + 6);
      ar_start = ars(va);
      last_beat_redirect(va, SRC_BE, RD_FENCE_I, main_va(0, 'h000), hit);
      if (hit) hits++;
      settle();
      push_block(va);
      settle();
      expect_count($sformatf("ARs for line of %h after a fence on its fill (last beat %0b)", va, hit
                   ), ars(va) - ar_start, 2);
    end
    expect_at_least("fences in the cycle of the last beat", hits, 2);
  endtask

  task automatic case_axi_error();
    int ar_before;
    int errors_before;
    begin_case("axi_error");
    errors_before = u_axi.err_bursts;
    bad_line[line_of(main_va(14, 'h100))] = 1'b1;
    bad_line[line_of(main_va(14, 'h1c0))] = 1'b1;
    push_block(main_va(14, 'h104));
    push_block(main_va(14, 'h1b0));
    push_pair(main_va(14, 'h1c4), main_va(14, 'h180));
    push_pair(main_va(14, 'h180), main_va(14, 'h13e));
    settle();
    expect_at_least("error bursts", u_axi.err_bursts - errors_before, 2);
    expect_at_least("slots with an access fault", axi_fault_slots, 40);

    // Nothing of the bad lines was installed, the good line was
    bad_line.delete();
    ar_before = u_axi.ar_count;
    push_block(main_va(14, 'h104));
    push_block(main_va(14, 'h1c4));
    push_block(main_va(14, 'h184));
    settle();
    expect_count("ARs after the error lines turned good", u_axi.ar_count - ar_before, 2);
  endtask

  task automatic case_tlb();
    int misses_before;
    begin_case("tlb");
    u_tlb.miss_ready_pct = 40;
    u_tlb.miss_delay_min = 10;
    u_tlb.miss_delay_max = 40;
    misses_before = u_tlb.miss_count;
    push_block(miss_va(0, 'h100));
    push_pair(miss_va(1, 'h7f0), miss_va(2, 'h010));
    push_block(fault_va(0, 'h200));
    push_block(fault_va(1, 'h300));
    push_pair(main_va(0, 'h040), fault_va(2, 'hff8));
    push_pair(miss_va(0, 'h13c), miss_va(1, 'h000));
    settle();
    for (int page = 0; page < 3; page++) begin
      expect_at_least($sformatf("L2 TLB requests for miss page %0d", page),
                      u_tlb.miss_count_vpn.exists(MISS_VPN + VPN_W'(page)
                      ) ? u_tlb.miss_count_vpn[MISS_VPN+VPN_W'(page)] : 0, 1);
    end
    expect_at_least("slots with a translation fault", tlb_fault_slots, 16 + 16 + 4);
  endtask

  // Zero halfwords from faulted translations, AXI errors and past the page end, with every
  // fetch queue entry first holding the data of a good block
  task automatic case_fault_zero();
    begin_case("fault_zero");
    bad_line[line_of(main_va(14, 'h100))] = 1'b1;
    bad_line[line_of(main_va(14, 'h1c0))] = 1'b1;
    for (int round = 0; round < 8; round++) begin
      block_ready_pct = round % 2 == 0 ? 100 : 40;
      for (int i = 0; i < 6; i++) begin
        push_pair(main_va(3, 'h40 * i + 2 * round), main_va(4, 'h40 * i + 'h24));
      end
      push_block(fault_va(0, 'h200 + 'h40 * round));
      push_pair(main_va(3, 'h100), fault_va(1, 'h300 + 'h2 * round));
      push_pair(fault_va(2, 'hff8), main_va(4, 'h1a0));
      push_block(main_va(5, 'hff8));
      push_pair(main_va(6, 'hfe2 + 'h4 * round), main_va(5, 'hff8));
      push_pair(main_va(14, 'h1b0), main_va(14, 'h104));
      push_block(main_va(7, 'hffe));
      settle();
    end
    expect_at_least("zero halfwords of faulted translations", zero_tlb_slots, 8 * 3 * 16);
    expect_at_least("zero halfwords of AXI error lines", zero_axi_slots, 8 * (8 + 16));
    expect_at_least("zero halfwords past the page end", zero_end_slots, 8 * (12 + 12 + 15));
  endtask

  task automatic case_probe();
    int ar_before;
    int misses_before;
    begin_case("probe");
    ar_before = u_axi.ar_count;
    for (int line = 0; line < 8; line++) push_probe(main_va(15, 'h040 * line));
    settle();
    expect_count("fills started by eight probes", u_axi.ar_count - ar_before, 8);
    ar_before = u_axi.ar_count;
    for (int line = 0; line < 8; line++) push_block(main_va(15, 'h040 * line + 'h1a));
    push_probe(main_va(15, 'h000));
    settle();
    expect_count("ARs for probed lines and a probe of a cached line", u_axi.ar_count - ar_before,
                 0);

    // A probe that misses the ITLB is dropped
    ar_before = u_axi.ar_count;
    misses_before = u_tlb.miss_count;
    push_probe(miss_va(3, 'h000));
    settle();
    expect_count("ARs for a probe missing the ITLB", u_axi.ar_count - ar_before, 0);
    expect_count("L2 TLB requests for a probe", u_tlb.miss_count - misses_before, 0);

    // Upper-half page
    ar_before = ars(hi_va(1, 'h200));
    push_probe(hi_va(1, 'h200));
    settle();
    expect_count("ARs for an upper-half probe", ars(hi_va(1, 'h200)) - ar_before, 1);
    push_block(hi_va(1, 'h210));
    settle();
    expect_count("ARs for a block on the probed upper-half line", ars(hi_va(1, 'h200)) - ar_before,
                 1);
  endtask

  task automatic case_reset_mid();
    int ar_before;
    int waited;
    begin_case("reset_mid");
    push_block(main_va(16, 'h000));
    settle();

    for (int round = 0; round < 2; round++) begin
      u_axi.lat_min = 40;
      u_axi.lat_max = 80;
      for (int index = 0; index < 6; index++) begin
        push_pair(main_va(17 + round, 'h100 * index + 'h30), main_va(18 + round, 'h100 * index));
      end
      push_block(miss_va(round, 'h500));
      push_probe(main_va(19, 'h800 + 'h40 * round));
      waited = 0;
      while (u_axi.outstanding < 3 && waited < 1000) begin
        tick();
        waited++;
      end
      expect_at_least("refills out when reset is asserted", u_axi.outstanding, 3);
      ar_before = ars(main_va(16, 'h000));
      if (round == 0) begin
        do_reset(3 + round, main_va(16, 'h000));
      end else begin
        do_reset(3 + round, main_va(16, 'h000), 1'b0);
      end
      u_axi.lat_min = 2;
      u_axi.lat_max = 20;
      settle();
      expect_count("ARs for a line cached before reset", ars(main_va(16, 'h000)) - ar_before, 1);
      for (int index = 0; index < 6; index++) begin
        push_pair(main_va(17 + round, 'h100 * index + 'h30), main_va(18 + round, 'h100 * index));
      end
      settle();
    end
  endtask

  task automatic case_bad_restart();
    int delivered;
    begin_case("bad_restart");
    push_pair(main_va(20, 'h000), main_va(20, 'h040));
    tick(3);
    do_redirect(SRC_BE, RD_TRAP, {1'b1, 39'h00_0000_1000}, 1'b1);
    delivered = pairs_checked;
    tick(200);
    expect_count("pairs after a bad restart", pairs_checked - delivered, 0);
    restart_at(main_va(20, 'h000));
    push_block(main_va(20, 'h020));
    settle();
  endtask

  // Pair rate. A pair takes one F0 cycle when its half-lines can all be read at once, and a
  // second one for the half-lines of block 1 that found their bank taken. Half-lines are
  // granted in age order. Two different half-lines cannot share a data bank (address bits
  // 7:5), nor a tag bank (bits 7:6) unless they lie in the same set (bits 13:6).
  function automatic int pair_cycles(pc_t first, pc_t second);
    logic [PC_W-6:0] halves[$];
    logic [PC_W-6:0] granted[$];
    pc_t starts[2];
    int cycles;
    starts = '{first, second};
    for (int k = 0; k < 2; k++) begin
      halves.push_back(starts[k][PC_W-1:5]);
      if (starts[k][4:1] != 0 && nslots_of(starts[k]) > 16 - int'(starts[k][4:1])) begin
        halves.push_back(starts[k][PC_W-1:5] + 1);
      end
    end
    cycles = 1;
    foreach (halves[h]) begin
      bit wait_bank;
      wait_bank = 1'b0;
      foreach (granted[g]) begin
        if (granted[g] != halves[h] && granted[g][2:0] == halves[h][2:0]) wait_bank = 1'b1;
        if (granted[g][2:1] == halves[h][2:1] && granted[g][8:1] != halves[h][8:1]) begin
          wait_bank = 1'b1;
        end
      end
      if (wait_bank) cycles = 2;
      else granted.push_back(halves[h]);
    end
    return cycles;
  endfunction

  function automatic int half_lines(pc_t start);
    return (start[4:1] != 0 && nslots_of(start) > 16 - int'(start[4:1])) ? 2 : 1;
  endfunction

  // One page of each set column, so that 256 lines fill every set once and stay cached
  function automatic pc_t rate_va();
    return main_va(int'($urandom % 4), int'($urandom % 'h1000) & 'hffe);
  endfunction

  // Back-to-back pairs that all hit: each must be taken and delivered at the model's rate
  task automatic rate_burst(string what, int count, int want_cycles);
    pc_t firsts[$];
    pc_t seconds[$];
    int costs[$];
    int halves_read;
    int halves_out;
    int tries;
    longint unsigned span;
    while (firsts.size() < count && tries < 100000) begin
      pc_t first;
      pc_t second;
      tries++;
      first  = rate_va();
      second = rate_va();
      if (want_cycles > 0 && pair_cycles(first, second) != want_cycles) continue;
      if (want_cycles == 1 && half_lines(first) + half_lines(second) < 4) continue;
      firsts.push_back(first);
      seconds.push_back(second);
      costs.push_back(pair_cycles(first, second));
    end
    if (firsts.size() < count) report($sformatf("%s: found only %0d pairs", what, firsts.size()));

    taken_at.delete();
    delivered_at.delete();
    delivered_halves.delete();
    halves_read = 0;
    rate_record = 1'b1;
    foreach (firsts[index]) begin
      push_pair(firsts[index], seconds[index]);
      halves_read += half_lines(firsts[index]) + half_lines(seconds[index]);
    end
    drain();
    rate_record = 1'b0;

    expect_count({what, ": pairs taken"}, taken_at.size(), firsts.size());
    expect_count({what, ": pairs delivered"}, delivered_at.size(), firsts.size());
    if (taken_at.size() != firsts.size() || delivered_at.size() != firsts.size()) return;
    for (int index = 0; index + 1 < firsts.size(); index++) begin
      if (taken_at[index+1] - taken_at[index] != longint'(costs[index])) begin
        report($sformatf(
               "%s: pair %0d (%h %h) taken %0d cycles after the one before, expected %0d",
               what,
               index + 1,
               firsts[index+1],
               seconds[index+1],
               taken_at[index+1] - taken_at[index],
               costs[index]
               ));
      end
      if (delivered_at[index+1] - delivered_at[index] != longint'(costs[index+1])) begin
        report($sformatf(
               "%s: pair %0d (%h %h) delivered %0d cycles after the one before, expected %0d",
               what,
               index + 1,
               firsts[index+1],
               seconds[index+1],
               delivered_at[index+1] - delivered_at[index],
               costs[index+1]
               ));
      end
    end
    foreach (delivered_at[index]) begin
      if (delivered_at[index] - taken_at[index] != longint'(1 + costs[index])) begin
        report($sformatf(
               "%s: pair %0d delivered %0d cycles after it was taken, expected %0d",
               what,
               index,
               delivered_at[index] - taken_at[index],
               1 + costs[index]
               ));
      end
    end
    halves_out = 0;
    foreach (delivered_halves[index]) halves_out += delivered_halves[index];
    span = delivered_at[$] - delivered_at[0] + 1;
    $display("tb_lk_icache: %s: %0d pairs, %0d half-line reads, %0d halfwords in %0d cycles", what,
             firsts.size(), halves_read, halves_out, span);
  endtask

  task automatic case_pair_rate();
    int ar_before;
    int conflicts_before;
    begin_case("pair_rate");

    // Every line of four pages, one per set
    for (int page = 0; page < 4; page++) begin
      for (int line = 0; line < 64; line += 2) begin
        push_pair(main_va(page, 64 * line), main_va(page, 64 * line + 64));
      end
    end
    settle();
    ar_before = u_axi.ar_count;
    conflicts_before = conflict_pairs;

    rate_burst("four reads a cycle", 200, 1);
    rate_burst("a bank taken in every pair", 100, 2);
    rate_burst("mixed pairs", 300, 0);
    block_ready_pct = 100;

    expect_count("ARs while every pair hits", u_axi.ar_count - ar_before, 0);
    expect_at_least("pairs with a bank conflict", conflict_pairs - conflicts_before, 100);
  endtask

  // Parity: arrays as the specification names them

  localparam string DUT_PATH = "tb_lk_icache.u_dut";
  localparam string DATA_MACRO_FORMAT =
      "u_data.g_bank[%0d].g_way[%0d].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro";
  localparam string TAG_MACRO_FORMAT =
      "u_data.g_tag_bank[%0d].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro";
  localparam int PLN_W = PADDR_W - PAGE_OFF_W;
  localparam int PARITY_OFFSET = 'h5c0;

  // Tag row: way W's tag parity at bit 176+W, the parity of its line's word i at 192+16W+i
  localparam int TAG_PARITY_LSB = IC_WAYS * PLN_W;
  localparam int DATA_PARITY_LSB = 192;

  typedef logic [PADDR_W-1:0] paddr_t;

  function automatic string data_macro(int bank, int way);
    return {DUT_PATH, ".", $sformatf(DATA_MACRO_FORMAT, bank, way)};
  endfunction

  function automatic string tag_macro(int tag_bank);
    return {DUT_PATH, ".", $sformatf(TAG_MACRO_FORMAT, tag_bank)};
  endfunction

  function automatic int set_of(paddr_t pa);
    return int'(pa[LINE_OFF_W+:IC_SET_W]);
  endfunction

  function automatic int bank_of(paddr_t pa);
    return int'(pa[7:5]);
  endfunction

  function automatic int row_of(paddr_t pa);
    return int'(pa[13:8]);
  endfunction

  function automatic logic [IC_HALF_BITS-1:0] half_read(paddr_t pa, int way);
    return u_dut.u_tb_arrays.data_read(bank_of(pa), way, row_of(pa));
  endfunction

  function automatic logic [PLN_W-1:0] tag_read(paddr_t pa, int way);
    logic [IC_HALF_BITS-1:0] row;
    row = u_dut.u_tb_arrays.tag_read(set_of(pa) % IC_TAG_BANKS, set_of(pa) / 4);
    return row[PLN_W*way+:PLN_W];
  endfunction

  function automatic logic [IC_HALF_BITS-1:0] half_expected(paddr_t pa);
    logic [IC_HALF_BITS-1:0] value;
    paddr_t base;
    base = {pa[PADDR_W-1:5], 5'd0};
    for (int half = 0; half < IC_HALF_BITS / 16; half++) begin
      value[16*half+:16] = mem_half(base + PADDR_W'(2 * half), epoch);
    end
    return value;
  endfunction

  // Flip one bit of the half-line holding pa, or of the line's tag
  function automatic void flip_data_row(int bank, int way, int row_index, int bit_index);
    logic [IC_HALF_BITS-1:0] row;
    row = u_dut.u_tb_arrays.data_read(bank, way, row_index);
    row[bit_index] = !row[bit_index];
    u_dut.u_tb_arrays.data_write(bank, way, row_index, row);
    parity_flips++;
  endfunction

  function automatic void flip_tag_row_bit(int set, int bit_index);
    logic [IC_HALF_BITS-1:0] row;
    row = u_dut.u_tb_arrays.tag_read(set % IC_TAG_BANKS, set / 4);
    row[bit_index] = !row[bit_index];
    u_dut.u_tb_arrays.tag_write(set % IC_TAG_BANKS, set / 4, row);
    parity_flips++;
  endfunction

  // Flip one bit of the half-line holding pa, or of the line's tag
  function automatic void flip_data(paddr_t pa, int way, int bit_index);
    flip_data_row(bank_of(pa), way, row_of(pa), bit_index);
  endfunction

  function automatic void flip_tag(paddr_t pa, int way, int bit_index);
    flip_tag_row_bit(set_of(pa), PLN_W * way + bit_index);
  endfunction

  function automatic void flip_tag_row(paddr_t pa, int bit_index);
    flip_tag_row_bit(set_of(pa), bit_index);
  endfunction

  function automatic int random_data_bit();
    return int'($urandom % IC_HALF_BITS);
  endfunction

  function automatic int random_tag_bit();
    return int'($urandom % PLN_W);
  endfunction

  // The line just installed must sit in the way our replacement model chose, as laid out
  task automatic expect_placed(pc_t va, int way);
    paddr_t pa;
    paddr_t half_pa;
    pa = phys_of(va);
    placement_checks++;
    if (tag_read(pa, way) != pa[PADDR_W-1:PAGE_OFF_W]) begin
      report($sformatf(
             "line %h (set %0d) not in way %0d of %s row %0d: tag %h, expected %h",
             pa,
             set_of(
                 pa
             ),
             way,
             tag_macro(
                 set_of(pa) % IC_TAG_BANKS
             ),
             set_of(
                 pa
             ) / 4,
             tag_read(
                 pa, way
             ),
             pa[PADDR_W-1:PAGE_OFF_W]
             ));
    end
    for (int half = 0; half < 2; half++) begin
      half_pa = {pa[PADDR_W-1:LINE_OFF_W], 1'(half), 5'd0};
      if (half_read(half_pa, way) != half_expected(half_pa)) begin
        report($sformatf(
               "line %h half %0d not in way %0d of %s row %0d",
               pa,
               half,
               way,
               data_macro(
                   bank_of(half_pa), way
               ),
               row_of(
                   half_pa
               )
               ));
      end
    end
  endtask

  // One access and what it must do: ARs for its line, parity events, miss events
  task automatic parity_access(string what, pc_t start, pc_t second, bit pair, pc_t refill_va,
                               int want_ars, int want_events);
    int ar_before;
    int events_before;
    int blocks_before;
    int misses_before;
    ar_before = ars(refill_va);
    misses_before = ev_miss_count;
    events_before = ev_parity_count;
    blocks_before = blocks_checked;
    if (pair) push_pair(start, second);
    else push_block(start);
    settle();
    expect_count({what, ": ARs for ", $sformatf("%h", refill_va)}, ars(refill_va) - ar_before,
                 want_ars);
    expect_count({what, ": parity events"}, ev_parity_count - events_before, want_events);
    expect_count({what, ": blocks checked"}, blocks_checked - blocks_before, pair ? 2 : 1);
    if (want_ars > 0) expect_at_least({what, ": miss events"}, ev_miss_count - misses_before, 1);
    parity_expected += want_events;
    parity_checks++;
  endtask

  // Four lines of one set, one per page whose frame is 0 modulo 4
  pc_t quad[4];

  task automatic fill_quad(int offset);
    quad = '{main_va(4, offset), main_va(12, offset), main_va(0, offset), main_va(8, offset)};
    for (int way = 1; way < IC_WAYS; way++) begin
      if (set_of(phys_of(quad[way])) != set_of(phys_of(quad[0]))) begin
        report("parity lines are not in one set");
      end
    end
    for (int way = 0; way < IC_WAYS; way++) begin
      parity_access($sformatf("install way %0d", way), quad[way] + 'h04, '0, 1'b0, quad[way], 1, 0);
      expect_placed(quad[way], way);
    end
  endtask

  task automatic begin_parity_case(string name);
    begin_case(name);
  endtask

  task automatic case_parity_data();
    begin_parity_case("parity_data");
    fill_quad(PARITY_OFFSET);

    // Error in the upper half of the hitting way: the lower half still hits
    flip_data(phys_of(quad[2]) + 32, 2, random_data_bit());
    parity_access("clean half of a line with an error", quad[2], '0, 1'b0, quad[2], 0, 0);
    parity_access("half with an error", quad[2] + 'h22, '0, 1'b0, quad[2], 1, 1);
    expect_placed(quad[2], 2);
    parity_access("refilled half", quad[2] + 'h20, '0, 1'b0, quad[2], 0, 0);

    // A block across both halves, error in the lower one
    flip_data(phys_of(quad[0]), 0, random_data_bit());
    parity_access("block across both halves", quad[0] + 'h12, '0, 1'b0, quad[0], 1, 1);
    expect_placed(quad[0], 0);

    // Lowest and highest bit of a half
    flip_data(phys_of(quad[3]), 3, 0);
    parity_access("bit 0 of a half", quad[3] + 'h02, '0, 1'b0, quad[3], 1, 1);
    flip_data(phys_of(quad[1]) + 32, 1, IC_HALF_BITS - 1);
    parity_access("bit 255 of a half", quad[1] + 'h3e, '0, 1'b0, quad[1], 1, 1);
    expect_placed(quad[1], 1);
  endtask

  task automatic case_parity_tag();
    begin_parity_case("parity_tag");
    fill_quad(PARITY_OFFSET);

    // Tag error in the way the access would hit
    flip_tag(phys_of(quad[1]), 1, random_tag_bit());
    parity_access("tag error in the hitting way", quad[1] + 'h08, '0, 1'b0, quad[1], 1, 1);
    expect_placed(quad[1], 1);

    // Tag error in another valid way: the access hits, that way goes
    flip_tag(phys_of(quad[3]), 3, random_tag_bit());
    parity_access("tag error in another way", quad[0] + 'h20, '0, 1'b0, quad[0], 0, 1);
    parity_access("line of the invalidated way", quad[3] + 'h10, '0, 1'b0, quad[3], 1, 0);
    expect_placed(quad[3], 3);

    // Top bit of the frame number
    flip_tag(phys_of(quad[2]), 2, PLN_W - 1);
    parity_access("tag bit 43", quad[2], '0, 1'b0, quad[2], 1, 1);
    expect_placed(quad[2], 2);

    // Bits between the tag parity and the data parity belong to no way
    flip_tag_row(phys_of(quad[0]), TAG_PARITY_LSB + IC_WAYS);
    flip_tag_row(phys_of(quad[0]), DATA_PARITY_LSB - 1);
    parity_access("unused tag row bits", quad[0] + 'h10, '0, 1'b0, quad[0], 0, 0);

    // Parity bits beside the tags: the tag parity of the hitting way, then the data parity
    // of another way in the half-line read
    flip_tag_row(phys_of(quad[0]), TAG_PARITY_LSB + 0);
    parity_access("tag parity bit of the hitting way", quad[0] + 'h08, '0, 1'b0, quad[0], 1, 1);
    expect_placed(quad[0], 0);
    flip_tag_row(phys_of(quad[1]), DATA_PARITY_LSB + 2 * 16 + 8 + 5);
    parity_access("data parity bit of another way", quad[1] + 'h20, '0, 1'b0, quad[1], 0, 1);
    parity_access("line of the invalidated way", quad[2] + 'h20, '0, 1'b0, quad[2], 1, 0);
    expect_placed(quad[2], 2);
  endtask

  task automatic case_parity_other_way();
    begin_parity_case("parity_other_way");
    fill_quad(PARITY_OFFSET);

    // Data error in a way that does not hit, in the half-line read
    flip_data(phys_of(quad[3]), 3, random_data_bit());
    parity_access("data error in another way", quad[1] + 'h06, '0, 1'b0, quad[1], 0, 1);
    parity_access("line of the invalidated way", quad[3] + 'h06, '0, 1'b0, quad[3], 1, 0);
    expect_placed(quad[3], 3);

    // The other half-line is not read, so its error waits for a read of that half
    flip_data(phys_of(quad[2]) + 32, 2, random_data_bit());
    parity_access("error in the half not read", quad[1], '0, 1'b0, quad[1], 0, 0);
    parity_access("error in the half read", quad[1] + 'h24, '0, 1'b0, quad[1], 0, 1);
    parity_access("line of the invalidated way", quad[2] + 'h30, '0, 1'b0, quad[2], 1, 0);
    expect_placed(quad[2], 2);

    // Two ways found bad by one read give one event
    flip_data(phys_of(quad[2]), 2, random_data_bit());
    flip_tag(phys_of(quad[3]), 3, random_tag_bit());
    parity_access("errors in two other ways", quad[0], '0, 1'b0, quad[0], 0, 1);
    parity_access("first of two invalidated ways", quad[2] + 'h04, '0, 1'b0, quad[2], 1, 0);
    parity_access("second of two invalidated ways", quad[3] + 'h08, '0, 1'b0, quad[3], 1, 0);
    expect_placed(quad[2], 2);
    expect_placed(quad[3], 3);
  endtask

  task automatic case_parity_invalid();
    begin_parity_case("parity_invalid");
    fill_quad(PARITY_OFFSET);

    // After a fence the four ways keep their contents but are invalid
    do_redirect(SRC_BE, RD_FENCE_I, main_va(0, 'h000));
    drain();
    parity_access("first line after the fence", quad[0] + 'h08, '0, 1'b0, quad[0], 1, 0);
    expect_placed(quad[0], 0);
    for (int way = 1; way < IC_WAYS; way++) begin
      flip_tag(phys_of(quad[way]), way, random_tag_bit());
      flip_data(phys_of(quad[way]), way, random_data_bit());
      flip_data(phys_of(quad[way]) + 32, way, random_data_bit());
    end
    parity_access("errors in invalid ways, lower half", quad[0] + 'h02, '0, 1'b0, quad[0], 0, 0);
    parity_access("errors in invalid ways, upper half", quad[0] + 'h30, '0, 1'b0, quad[0], 0, 0);
    parity_access("errors in invalid ways, both halves", quad[0] + 'h1a, '0, 1'b0, quad[0], 0, 0);

    // A stale line in an invalid way misses and lands in the lowest invalid way
    parity_access("stale line after the fence", quad[2] + 'h2c, '0, 1'b0, quad[2], 1, 0);
    expect_placed(quad[2], 1);
  endtask

  task automatic case_parity_pair_bank();
    pc_t other;
    int conflicts_before;
    int base[pc_t];
    begin_parity_case("parity_pair_bank");
    other = main_va(4, PARITY_OFFSET + 'h100);
    base[other] = ars(other);
    for (int page = 0; page < 16; page += 4)
      base[main_va(page, PARITY_OFFSET)] = ars(main_va(page, PARITY_OFFSET));
    conflicts_before = conflict_pairs;
    fill_quad(PARITY_OFFSET);

    // Same bank, rows four sets apart
    parity_access("install the other row", other, '0, 1'b0, other, 1, 0);
    expect_placed(other, 0);
    if (bank_of(
            phys_of(other)
        ) != bank_of(
            phys_of(quad[0])
        ) || row_of(
            phys_of(other)
        ) == row_of(
            phys_of(quad[0])
        )) begin
      report("pair blocks are not in one bank on two rows");
    end

    flip_data(phys_of(quad[0]), 0, random_data_bit());
    parity_access("pair, error in the first block", quad[0], other, 1'b1, quad[0], 1, 1);
    expect_count("ARs for the clean block of the pair", ars(other) - base[other], 1);
    flip_data(phys_of(other), 0, random_data_bit());
    parity_access("pair, error in the second block", quad[0] + 'h02, other + 'h04, 1'b1, other, 1,
                  1);
    expect_count("ARs for the clean first block", ars(quad[0]) - base[quad[0]], 2);
    flip_data(phys_of(quad[0]), 0, random_data_bit());
    parity_access("pair swapped, error in the second block", other + 'h08, quad[0] + 'h0a, 1'b1,
                  quad[0], 1, 1);
    expect_count("ARs for the clean first block", ars(other) - base[other], 2);

    // Same bank and row: the first block's read finds the error in the second block's way
    flip_data(phys_of(quad[2]), 2, random_data_bit());
    parity_access("pair on one row, error in the second", quad[1] + 'h04, quad[2] + 'h06, 1'b1,
                  quad[2], 1, 1);
    expect_count("ARs for the clean block on the row", ars(quad[1]) - base[quad[1]], 1);
    expect_placed(quad[2], 2);
    expect_at_least("parity pairs with a bank conflict", conflict_pairs - conflicts_before, 3);
  endtask

  // Two flips keep the tag parity and copy another way's tag into this one
  task automatic case_parity_multi_hit();
    logic [PLN_W-1:0] difference;
    int flips;
    int way3_base;
    begin_parity_case("parity_multi_hit");
    way3_base = ars(main_va(8, PARITY_OFFSET));
    fill_quad(PARITY_OFFSET);
    difference = phys_of(quad[0]) >> PAGE_OFF_W ^ phys_of(quad[1]) >> PAGE_OFF_W;
    flips = $countones(difference);
    if (flips != 2) report($sformatf("frames of ways 0 and 1 differ in %0d bits, not 2", flips));
    for (int index = 0; index < PLN_W; index++) begin
      if (difference[index]) flip_tag(phys_of(quad[1]), 1, index);
    end
    if (tag_read(phys_of(quad[1]), 1) != tag_read(phys_of(quad[0]), 0)) begin
      report("forged tag of way 1 does not equal the tag of way 0");
    end
    parity_access("two ways with one tag", quad[0] + 'h0c, '0, 1'b0, quad[0], 1, 1);
    expect_placed(quad[0], 0);
    parity_access("line whose tag was copied over", quad[1] + 'h0c, '0, 1'b0, quad[1], 1, 0);
    expect_placed(quad[1], 1);
    parity_access("ways 2 and 3 untouched", quad[2] + 'h2e, quad[3], 1'b1, quad[2], 0, 0);
    expect_count("ARs for way 3", ars(quad[3]) - way3_base, 1);
  endtask

  // Random traffic

  function automatic pc_t random_va();
    int pick;
    int offset;
    pick   = int'($urandom % 100);
    offset = (int'($urandom % 10) == 0) ? 'hfc0 + int'($urandom % 'h40) : int'($urandom % 'h1000);
    offset = offset & 'hffe;
    if (pick < 70) return main_va(int'($urandom % MAIN_PAGES), offset);
    if (pick < 76) return hi_va(int'($urandom % HI_PAGES), offset);
    if (pick < 88) return syn_va((($urandom % 4) == 0) ? 4 : int'($urandom % 3), offset);
    if (pick < 96) return miss_va(int'($urandom % MISS_PAGES), offset);
    return fault_va(int'($urandom % FAULT_PAGES), offset);
  endfunction

  function automatic pc_t random_second(pc_t first);
    pc_t next;
    if ($urandom % 2 == 1) begin
      next = first + PC_W'(2 * nslots_of(first));
      if (has_page(next)) return next;
    end
    return random_va();
  endfunction

  task automatic random_knobs();
    u_axi.ar_ready_pct = 30 + int'($urandom % 71);
    u_axi.r_gap_pct = int'($urandom % 60);
    u_axi.lat_min = int'($urandom % 10);
    u_axi.lat_max = u_axi.lat_min + int'($urandom % 60);
    u_tlb.miss_ready_pct = 20 + int'($urandom % 81);
    u_tlb.miss_delay_min = 1 + int'($urandom % 10);
    u_tlb.miss_delay_max = u_tlb.miss_delay_min + int'($urandom % 50);
    block_ready_pct = 30 + int'($urandom % 71);
    fetch_gap_pct = int'($urandom % 50);
    probe_gap_pct = int'($urandom % 50);
  endtask

  // A random bit of the tag or data of a set near recent fetches, any way, valid or not
  task automatic random_flip();
    pc_t va;
    int  set;
    int  way;
    va  = ($urandom % 2 == 1) ? last_start : random_va();
    set = int'(va[LINE_OFF_W+:IC_SET_W]);
    way = int'($urandom % IC_WAYS);
    if ($urandom % 2 == 1) flip_tag_row_bit(set, PLN_W * way + int'($urandom % PLN_W));
    else flip_data_row(2 * (set % 4) + int'($urandom % 2), way, set / 4, random_data_bit());
  endtask

  task automatic case_random(int pairs);
    int pushed;
    int flip_wait;
    int hold_left;
    int redirects_before;
    int fences_before;
    int pairs_before;
    test_name = "random";
    $display("tb_lk_icache: case random, %0d pairs", pairs);
    axi_defaults();
    bad_line.delete();
    for (int index = 0; index < 12; index++) begin
      bad_line[line_of(main_va(int'($urandom%MAIN_PAGES), int'($urandom%64)*64))] = 1'b1;
    end
    do_reset(RESET_CYCLES, random_va());
    redirects_before = redirects;
    fences_before = fences;
    pairs_before = pairs_checked;
    pushed = 0;
    hold_left = 0;
    flip_wait = parity_every;
    while (pushed < pairs) begin
      tick();
      if (parity_every > 0 && --flip_wait == 0) begin
        random_flip();
        flip_wait = parity_every;
      end
      if (pair_q.size() < 4 && ($urandom % 100) < 70) begin
        pc_t first;
        first = random_va();
        if ($urandom % 3 != 0) push_pair(first, random_second(first));
        else push_block(first);
        pushed++;
      end
      if (probe_q.size() < 3 && ($urandom % 100) < 15) push_probe(random_va());
      if (($urandom % 150) == 0) begin
        int kind_pick;
        rd_kind_e kind;
        rd_src_e src;
        kind_pick = int'($urandom % 100);
        kind = kind_pick < 15 ? RD_FENCE_I : kind_pick < 25 ? RD_TRAP : RD_BRANCH;
        src = kind == RD_BRANCH ? rd_src_e'($urandom % 3) : SRC_BE;
        do_redirect(src, kind, random_va(), ($urandom % 40) == 0);
        if (restart.bad || redirect_req.bad) begin
          tick(20);
          restart_at(random_va());
        end
      end
      if (($urandom % 200) == 0) begin
        pc_t va;
        va = ($urandom % 2 == 1) ? miss_va(int'($urandom % MISS_PAGES), 0) :
            main_va(int'($urandom % MAIN_PAGES), 0);
        set_present(key_of(va), 1'b0);
      end
      if (($urandom % 500) == 0) random_knobs();
      if (($urandom % 4000) == 0) begin
        u_axi.hold_r = 1'b0;
        hold_left = 0;
        do_reset(1 + int'($urandom % RESET_CYCLES), random_va(), $urandom % 2 == 1);
      end
      if (hold_left > 0) begin
        hold_left--;
        if (hold_left == 0) u_axi.hold_r = 1'b0;
      end else if (($urandom % 400) == 0) begin
        u_axi.hold_r = 1'b1;
        hold_left = 100 + int'($urandom % 200);
      end
    end
    u_axi.hold_r = 1'b0;
    settle();
    expect_at_least("random pairs delivered", pairs_checked - pairs_before, pairs / 4);
    expect_at_least("random redirects", redirects - redirects_before, pairs / 100);
    expect_at_least("random fences", fences - fences_before, 1);
    expect_at_least("random error bursts", u_axi.err_bursts, 1);
    expect_at_least("random L2 TLB requests", u_tlb.miss_count, 1);
    expect_at_least("random slots with a translation fault", tlb_fault_slots, 1);
    expect_count("most refills outstanding in random traffic", u_axi.max_outstanding, 8);
    expect_at_least("random resets", resets, 2);
    expect_at_least("random last beats in a redirect cycle", redirect_on_last, 1);
    expect_at_least("random last beats in a fence cycle", fence_on_last, 1);
    if (parity_every > 0) begin
      expect_at_least("parity events under random flips", ev_parity_count, 20);
      if (ev_parity_count > parity_flips) begin
        report($sformatf("%0d parity events for %0d flipped bits", ev_parity_count, parity_flips));
      end
      parity_free = 1'b1;
    end
  endtask

  // Run and verdict

  task automatic finish();
    $display("tb_lk_icache: %s ended at cycle %0d", test_name, cycle);
    $display("tb_lk_icache: %s pairs %0d blocks %0d data slots %0d tlb fault slots %0d", test_name,
             pairs_checked, blocks_checked, data_slots, tlb_fault_slots);
    $display("tb_lk_icache: zero halfwords %0d translation fault %0d AXI error %0d page end",
             zero_tlb_slots, zero_axi_slots, zero_end_slots);
    $display("tb_lk_icache: access fault slots %0d conflicts %0d redirects %0d fences %0d",
             axi_fault_slots, conflict_pairs, redirects, fences);
    $display("tb_lk_icache: ARs %0d error bursts %0d most outstanding %0d probes %0d",
             u_axi.ar_count, u_axi.err_bursts, u_axi.max_outstanding, probes_taken);
    $display("tb_lk_icache: L2 TLB requests %0d miss events %0d parity events %0d resets %0d",
             u_tlb.miss_count, ev_miss_count, ev_parity_count, resets);
    $display("tb_lk_icache: parity flips %0d accesses %0d events expected %0d placements %0d",
             parity_flips, parity_checks, parity_expected, placement_checks);
    $display("tb_lk_icache: held last beats %0d taken with the redirect, %0d later",
             u_axi.held_hits, u_axi.held_misses);
    $display("tb_lk_icache: last beats in a redirect cycle %0d, in a fence cycle %0d",
             redirect_on_last, fence_on_last);
    $display("tb_lk_icache: next pair indices checked %0d times", next_checks);
    // Directed cases may never deliver two pairs back to back, random traffic always does
    if (test_name == "random" && next_checks == 0) report("next pair indices never checked");
    if (fault_page_ars > 0) begin
      $display("tb_lk_icache: note: %0d ARs to pages the translation faults", fault_page_ars);
    end
    if (errors == 0 && u_axi.protocol_errors == 0 && u_tlb.unknown_lookups == 0) begin
      $display("tb_lk_icache: PASS");
    end else begin
      $error("tb_lk_icache: FAIL, %0d check errors, %0d AXI protocol errors", errors,
             u_axi.protocol_errors);
    end
    $finish;
  endtask

  task automatic setup_pages();
    int alias_pages[4] = '{0, 1, 2, 4};
    epoch = 1;
    for (int page = 0; page < MAIN_PAGES; page++) begin
      add_page(main_va(page, 0), MAIN_PPN + PPN_W'(7 * page), FAULT_NONE, 1'b1);
    end
    for (int page = 0; page < HI_PAGES; page++) begin
      add_page(hi_va(page, 0), HI_PPN + PPN_W'(page), FAULT_NONE, 1'b1);
    end
    foreach (alias_pages[index]) add_page(syn_va(alias_pages[index], 0), SYN_PPN, FAULT_NONE, 1'b1);
    for (int page = 0; page < MISS_PAGES; page++) begin
      add_page(miss_va(page, 0), MISS_PPN + PPN_W'(page), FAULT_NONE, 1'b0);
    end
    add_page(fault_va(0, 0), FAULT_PPN, FAULT_PAGE, 1'b1);
    add_page(fault_va(1, 0), FAULT_PPN + 1, FAULT_ACCESS, 1'b0);
    add_page(fault_va(2, 0), FAULT_PPN + 2, FAULT_PAGE, 1'b0);
  endtask

  initial begin
    int pairs;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("PAIRS=%d", pairs)) pairs = 20000;
    void'($value$plusargs("PARITY_EVERY=%d", parity_every));
    setup_pages();
    tick(RESET_CYCLES + 2);
    case (test_name)
      "hits_misses": case_hits_misses();
      "bank_conflict": case_bank_conflict();
      "fill_collide": case_fill_collide();
      "eight_fills": case_eight_fills();
      "same_line": case_same_line();
      "synonym": case_synonym();
      "redirect_rlast": case_redirect_rlast();
      "fence": case_fence();
      "axi_error": case_axi_error();
      "tlb": case_tlb();
      "probe": case_probe();
      "reset_mid": case_reset_mid();
      "bad_restart": case_bad_restart();
      "pair_rate": case_pair_rate();
      "fault_zero": case_fault_zero();
      "parity_data": case_parity_data();
      "parity_tag": case_parity_tag();
      "parity_other_way": case_parity_other_way();
      "parity_invalid": case_parity_invalid();
      "parity_pair_bank": case_parity_pair_bank();
      "parity_multi_hit": case_parity_multi_hit();
      "random": case_random(pairs);
      "all": begin
        case_hits_misses();
        case_bank_conflict();
        case_fill_collide();
        case_eight_fills();
        case_same_line();
        case_synonym();
        case_redirect_rlast();
        case_fence();
        case_axi_error();
        case_tlb();
        case_probe();
        case_reset_mid();
        case_bad_restart();
        case_pair_rate();
        case_fault_zero();
        case_parity_data();
        case_parity_tag();
        case_parity_other_way();
        case_parity_invalid();
        case_parity_pair_bank();
        case_parity_multi_hit();
      end
      default: report($sformatf("unknown test %s", test_name));
    endcase
    if (!parity_free) expect_count("parity events", ev_parity_count, parity_expected);
    if (test_name.substr(0, 6) == "parity") begin
      expect_at_least("parity accesses checked", parity_checks, 8);
      expect_at_least("lines found where the specification places them", placement_checks, 5);
      expect_at_least("bits flipped", parity_flips, 1);
    end
    expect_at_least("pairs checked", pairs_checked, 3);
    expect_at_least("data slots checked", data_slots, 40);
    finish();
  end

endmodule
