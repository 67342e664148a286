// L2 TLB model against the page map that sw/vm_sv39.c builds

module tb_lk_l2tlb_bfm;
  import lk_pkg::*;

  localparam int ITLB_LAT = 9;
  localparam int JITTER = 6;
  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int REQUESTS_PER_PHASE = 400;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int IDS = 1 << L2TLB_ID_W;

  // Kernel constants: roots, ASIDs and mappings (see the table in doc/golden_path.rst)
  localparam logic [63:0] SATP_A = 64'h8000_5000_0008_0040;
  localparam logic [63:0] SATP_B = 64'h8000_6000_0008_0041;
  localparam logic [ASID_W-1:0] ASID_A = 16'd5;
  localparam logic [ASID_W-1:0] ASID_B = 16'd6;
  localparam logic [VPN_W-1:0] VPN_PAGE0 = 27'h40600;
  localparam logic [VPN_W-1:0] VPN_PAGE1 = 27'h40601;
  localparam logic [VPN_W-1:0] VPN_MEGA = 27'h40000;
  localparam logic [VPN_W-1:0] VPN_RAM = 27'h80000;
  localparam logic [VPN_W-1:0] VPN_GIGA_END = 27'h40000;
  localparam logic [VPN_W-1:0] MEGA_PAGES = 27'h200;
  localparam logic [VPN_W-1:0] VPN_MISALIGNED = 27'h40200;
  localparam logic [VPN_W-1:0] VPN_NO_ACCESSED = 27'h40602;
  localparam logic [VPN_W-1:0] VPN_WRITE_ONLY = 27'h40400;

  // Fewer would mean the traffic went wrong, not that the model is right
  localparam int MIN_CHECKS = 700;
  localparam int MIN_FAULTS = 50;

  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_ready;
  l2tlb_req_t req;
  logic resp_valid;
  l2tlb_resp_t resp;

  lk_l2tlb_bfm #(
      .ITLB_LAT(ITLB_LAT),
      .JITTER(JITTER),
      .SEED(9),
      .REQ_STALL_PCT(15)
  ) u_bfm (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req(req),
      .o_resp_valid(resp_valid),
      .o_resp(resp)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  typedef struct {
    bit              valid;
    l2tlb_req_t      req;
    longint unsigned accepted;
    bit              forced;
    int              order;
  } pending_t;

  pending_t pending[IDS];
  longint unsigned cycle;
  int errors;
  int checks;
  int faults_seen;
  int out_of_order;
  int issued;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic l2tlb_resp_t leaf(logic [1:0] level, logic [PPN_W-1:0] ppn, bit is_global,
                                       bit exec);
    l2tlb_resp_t expected;
    expected = '0;
    expected.level = level;
    expected.ppn = ppn;
    expected.g = is_global;
    expected.x = exec;
    expected.r = 1'b1;
    return expected;
  endfunction

  function automatic l2tlb_resp_t expected_of(l2tlb_req_t request);
    l2tlb_resp_t expected;
    logic [VPN_W-1:0] vpn;
    vpn = request.vpn;
    expected = '0;
    expected.fault = 1'b1;
    if (vpn < VPN_GIGA_END) expected = leaf(2, 44'h80000, 1'b1, 1'b1);
    else if (vpn >= VPN_MEGA && vpn < VPN_MEGA + MEGA_PAGES)
      expected = leaf(1, 44'h80200, 1'b0, 1'b1);
    else if (vpn == VPN_PAGE0) expected = leaf(0, 44'h80031, 1'b0, 1'b1);
    else if (vpn == VPN_PAGE1)
      expected = leaf(0, request.asid == ASID_A ? 44'h80030 : 44'h80032, 1'b0, 1'b1);
    else if (vpn >= VPN_RAM && vpn < VPN_RAM + MEGA_PAGES)
      expected = leaf(1, 44'h80000, 1'b0, 1'b0);
    expected.id = request.id;
    return expected;
  endfunction

  function automatic logic [VPN_W-1:0] pick_vpn();
    case ($urandom_range(
        8
    ))
      0: return VPN_W'($urandom_range(32'h3ffff));
      1: return VPN_MEGA + VPN_W'($urandom_range(32'h1ff));
      2: return VPN_PAGE0;
      3: return VPN_PAGE1;
      4: return VPN_RAM + VPN_W'($urandom_range(32'h1ff));
      5: return VPN_PAGE0 + VPN_W'($urandom_range(2, 32'h1ff));
      6: begin
        case ($urandom_range(
            2
        ))
          0: return VPN_MISALIGNED + VPN_W'($urandom_range(32'h1ff));
          1: return VPN_NO_ACCESSED;
          default: return VPN_WRITE_ONLY + VPN_W'($urandom_range(2));
        endcase
      end
      7: return VPN_MEGA + MEGA_PAGES + VPN_W'($urandom_range(32'h3ff));
      default: return VPN_W'($urandom);
    endcase
  endfunction

  task automatic check_response(l2tlb_resp_t got);
    int id;
    l2tlb_resp_t expected;
    int latency;
    id = int'(got.id);
    if (!pending[id].valid) begin
      fail($sformatf("response for ID %0d with nothing outstanding", id));
      return;
    end
    if (pending[id].forced) begin
      expected = '0;
      expected.fault = 1'b1;
      expected.id = got.id;
    end else begin
      expected = expected_of(pending[id].req);
    end
    if (got !== expected)
      fail($sformatf(
           "ASID %0d VPN %h: response %p, expected %p",
           pending[id].req.asid,
           pending[id].req.vpn,
           got,
           expected
           ));
    // one response a cycle, so a walk due with the other one may wait a cycle more
    latency = int'(cycle - pending[id].accepted);
    if (latency < ITLB_LAT || latency > ITLB_LAT + JITTER + IDS - 1)
      fail($sformatf("response after %0d cycles, ITLB_LAT %0d JITTER %0d", latency, ITLB_LAT, JITTER
           ));
    foreach (pending[i]) begin
      if (pending[i].valid && i != id && pending[i].order < pending[id].order) out_of_order++;
    end
    faults_seen += int'(got.fault);
    checks++;
    pending[id].valid = 1'b0;
  endtask

  task automatic traffic(int count);
    int target;
    bit held_forced;
    target = issued + count;
    while (issued < target || req_valid) begin
      @(posedge clk);
      cycle++;
      if (resp_valid) check_response(resp);
      if (req_valid && req_ready) begin
        logic [L2TLB_ID_W-1:0] id;
        id = req.id;
        pending[id].valid = 1'b1;
        pending[id].req = req;
        pending[id].accepted = cycle;
        pending[id].forced = held_forced;
        pending[id].order = issued;
        issued++;
        req_valid <= 1'b0;
      end else if (!req_valid && issued < target && $urandom_range(2) != 0) begin
        int free[$];
        foreach (pending[i]) begin
          if (!pending[i].valid) free.push_back(i);
        end
        if (free.size() > 0) begin
          l2tlb_req_t request;
          int pick;
          pick = $urandom_range(free.size() - 1);
          request.id = L2TLB_ID_W'(free[pick]);
          request.vpn = pick_vpn();
          request.asid = $urandom_range(1) != 0 ? ASID_A : ASID_B;
          held_forced = 1'b0;
          if ($urandom_range(19) == 0) begin
            u_bfm.inject_fault(request.vpn);
            held_forced = 1'b1;
          end
          req <= request;
          req_valid <= 1'b1;
        end
      end
    end
  endtask

  task automatic drain();
    bit busy;
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      cycle++;
      if (resp_valid) check_response(resp);
      busy = 1'b0;
      foreach (pending[i]) busy |= pending[i].valid;
    end
  endtask

  initial begin
    int in_flight;

    errors = 0;
    checks = 0;
    faults_seen = 0;
    out_of_order = 0;
    issued = 0;
    cycle = 0;
    foreach (pending[i]) pending[i].valid = 1'b0;

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    u_bfm.set_satp(SATP_A);
    u_bfm.set_satp(SATP_B);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    traffic(REQUESTS_PER_PHASE);

    // Reset with walks in flight: nothing may answer them afterwards
    in_flight = 0;
    foreach (pending[i]) in_flight += int'(pending[i].valid);
    if (in_flight == 0) fail("no walk in flight at the mid-traffic reset");
    rst_n <= 1'b0;
    foreach (pending[i]) pending[i].valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (ITLB_LAT + JITTER + 2) begin
      @(posedge clk);
      cycle++;
      if (resp_valid) fail("response to a walk dropped by reset");
    end

    traffic(REQUESTS_PER_PHASE);
    drain();

    if (checks < MIN_CHECKS) fail($sformatf("only %0d responses checked", checks));
    if (faults_seen < MIN_FAULTS) fail($sformatf("only %0d faults seen", faults_seen));
    if (out_of_order == 0) fail("no response overtook an older walk");
    $display("tb_lk_l2tlb_bfm: %0d responses checked, %0d faults, %0d out of order, %0d errors",
             checks, faults_seen, out_of_order, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_lk_l2tlb_bfm: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
