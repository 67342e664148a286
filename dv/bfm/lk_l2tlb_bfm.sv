// L2 TLB model that walks the Sv39 page tables held in the program image

module lk_l2tlb_bfm
  import lk_pkg::*;
#(
    parameter int ITLB_LAT = 10,
    parameter int JITTER = 0,
    parameter longint unsigned MEM_BASE = 64'h8000_0000,
    parameter int MEM_BYTES = 32'h0040_0000,
    parameter int SEED = 1,
    parameter int REQ_STALL_PCT = 0,
    parameter bit PAGE_RULE = 1'b0,
    parameter string IMAGE = ""
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_req_valid,
    output logic        o_req_ready,
    input  l2tlb_req_t  i_req,
    output logic        o_resp_valid,
    output l2tlb_resp_t o_resp
);

  localparam int IDS = 1 << L2TLB_ID_W;
  localparam int WORDS = MEM_BYTES / 4;
  localparam int LEVELS = 3;
  localparam int VPN_PART_W = 9;
  localparam int PTE_BYTES = 8;
  localparam int SATP_MODE_SV39 = 8;
  localparam int NO_WALK = -1;

  // PTE bits
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_PPN_LSB = 10;
  localparam int PTE_RESERVED_LSB = 54;

  logic [31:0] mem[WORDS];
  logic [PPN_W-1:0] root_of_asid[int unsigned];
  bit forced_fault[longint unsigned];

  typedef struct {
    bit              valid;
    longint unsigned due;
    l2tlb_resp_t     resp;
  } walk_slot_t;

  walk_slot_t             walks                [IDS];
  l2tlb_req_t             req_held;
  logic                   req_waiting;
  int                     latency;
  int                     jitter;
  int                     req_stall_pct;
  longint unsigned        cycle;
  bit                     reset_seen = 1'b0;
  logic            [31:0] rng_state;

  // Counters the testbenches read
  int                     served;
  int                     faults;
  int                     reordered;

  // Port registers, under the traffic offered through a mid-run reset
  logic                   req_ready_q;
  logic                   resp_valid_q;
  l2tlb_resp_t            resp_q;

  // With +RESET_TRAFFIC, in every reset after the first, the request ready is offered from R,
  // the first cycle with i_rst_n low, through E, the first with it high again, and a leaf
  // response for no walk from R+1 to E. The IFU works as usual in R, so no stray response is
  // offered there.
  bit                     reset_traffic = 1'b0;
  bit                     booted = 1'b0;
  logic                   rst_n_q = 1'b0;
  logic                   offer_ready;
  logic                   offer_stray;
  l2tlb_resp_t            offer_resp;
  int                     offers = 0;

  assign offer_ready  = reset_traffic && booted && (!i_rst_n || !rst_n_q);
  assign offer_stray  = reset_traffic && booted && !rst_n_q;
  assign o_req_ready  = offer_ready || req_ready_q;
  assign o_resp_valid = offer_stray || resp_valid_q;
  assign o_resp       = offer_stray ? offer_resp : resp_q;

  function automatic l2tlb_resp_t stray_leaf(int count);
    l2tlb_resp_t resp;
    resp = '0;
    resp.id = L2TLB_ID_W'(count);
    resp.ppn = PPN_W'(32'h8_0123 + 32'(count));
    resp.u = 1'b1;
    resp.x = 1'b1;
    resp.r = 1'b1;
    return resp;
  endfunction

  always @(posedge i_clk) begin
    if (offer_stray) offers++;
    offer_resp <= stray_leaf(offers);
    booted     <= booted || (i_rst_n && rst_n_q);
    rst_n_q    <= i_rst_n;
  end

  // One request per page: what the ITLB must still hold or wait for
  typedef struct {
    bit                valid;
    bit                dropped;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
  } named_t;

  typedef struct {
    bit                valid;
    logic [VPN_W-1:0]  vpn;
    logic [1:0]        level;
    logic [ASID_W-1:0] asid;
    logic              g;
  } held_leaf_t;

  named_t     named             [IDS];
  held_leaf_t held_leaf;
  bit         sfence_seen;
  sfence_t    sfence_op;
  bit         req_dropped;
  bit         satp_seen;
  int         rule_requests;
  int         rule_beside_named;
  int         rule_beside_leaf;
  int         rule_errors;
  int         rule_spared;

  function automatic logic [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return percent > 0 && int'(next_random() % 100) < percent;
  endfunction

  function automatic bit in_memory(longint unsigned addr);
    return addr >= MEM_BASE && addr - MEM_BASE + 64'(PTE_BYTES) <= longint'(MEM_BYTES);
  endfunction

  function automatic logic [63:0] read_pte(longint unsigned addr);
    int word;
    word = int'((addr - MEM_BASE) >> 2);
    return {mem[word+1], mem[word]};
  endfunction

  task automatic load(string path);
    foreach (mem[i]) mem[i] = '0;
    $readmemh(path, mem);
  endtask

  // Every satp write the back end sends; walks use the root of the request's ASID
  task automatic set_satp(logic [63:0] satp);
    if (int'(satp[63:60]) == SATP_MODE_SV39) root_of_asid[int'(satp[59:44])] = satp[PPN_W-1:0];
  endtask

  // The testbench reports sfence.vma and satp writes at the ports, between edges
  task automatic note_sfence(sfence_t op);
    sfence_seen = 1'b1;
    sfence_op   = op;
  endtask

  task automatic note_satp();
    satp_seen = 1'b1;
  endtask

  function automatic bit leaf_covers(held_leaf_t leaf, logic [VPN_W-1:0] vpn,
                                     logic [ASID_W-1:0] asid);
    int shift;
    shift = VPN_PART_W * int'(leaf.level);
    return leaf.valid && (leaf.g || leaf.asid == asid) && (leaf.vpn >> shift) == (vpn >> shift);
  endfunction

  // An sfence.vma with no operand names every entry. An address names the leaf that maps it, in
  // any ASID, and an ASID names the leaves of that ASID that are not global.
  function automatic bit sfence_names(sfence_t op, held_leaf_t leaf);
    int shift;
    bit addr_hit;
    bit asid_hit;
    shift = VPN_PART_W * int'(leaf.level);
    addr_hit = (VPN_W'(op.addr >> PAGE_OFF_W) >> shift) == (leaf.vpn >> shift);
    asid_hit = !leaf.g && leaf.asid == op.asid;
    if (op.addr_valid && op.asid_valid) return addr_hit && asid_hit;
    if (op.addr_valid) return addr_hit;
    if (op.asid_valid) return asid_hit;
    return 1'b1;
  endfunction

  function automatic void rule_clear();
    held_leaf.valid = 1'b0;
    foreach (named[i]) named[i].valid = 1'b0;
    sfence_seen = 1'b0;
    satp_seen   = 1'b0;
    req_dropped = 1'b0;
  endfunction

  // Only the newest leaf is known to be held: any other fill may have replaced it. A leaf that
  // meets an sfence.vma, or answers a request an sfence.vma dropped, is not installed.
  function automatic void rule_response(l2tlb_resp_t resp);
    int id;
    id = int'(resp.id);
    if (!sfence_seen && named[id].valid && !named[id].dropped && !resp.fault) begin
      held_leaf.valid = resp.x;
      held_leaf.vpn = named[id].vpn;
      held_leaf.level = resp.level;
      held_leaf.asid = named[id].asid;
      held_leaf.g = resp.g;
    end
    named[id].valid = 1'b0;
  endfunction

  function automatic void rule_request(l2tlb_req_t req);
    rule_requests++;
    foreach (named[i]) begin
      if (named[i].valid && !named[i].dropped) begin
        rule_beside_named++;
        if (named[i].vpn == req.vpn && named[i].asid == req.asid) begin
          rule_errors++;
          $error("lk_l2tlb_bfm: request for VPN %h ASID %0d while ID %0d names it", req.vpn,
                 req.asid, i);
        end
      end
    end
    if (held_leaf.valid) begin
      rule_beside_leaf++;
      if (leaf_covers(held_leaf, req.vpn, req.asid)) begin
        rule_errors++;
        $error(
            "lk_l2tlb_bfm: request for VPN %h ASID %0d, which the leaf of VPN %h level %0d ASID %0d returned last covers",
            req.vpn, req.asid, held_leaf.vpn, held_leaf.level, held_leaf.asid);
      end
    end
  endfunction

  // The next walk of this VPN returns a fault whatever the tables hold
  task automatic inject_fault(logic [VPN_W-1:0] vpn);
    forced_fault[longint'(vpn)] = 1'b1;
  endtask

  function automatic l2tlb_resp_t walk(logic [VPN_W-1:0] vpn, logic [PPN_W-1:0] root);
    l2tlb_resp_t resp;
    longint unsigned table_addr;
    longint unsigned pte_addr;
    logic [63:0] pte;
    logic [PPN_W-1:0] ppn;

    resp = '0;
    resp.fault = 1'b1;
    table_addr = longint'(root) << PAGE_OFF_W;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      pte_addr = table_addr + PTE_BYTES * longint'(vpn[VPN_PART_W*level+:VPN_PART_W]);
      if (!in_memory(pte_addr)) return resp;
      pte = read_pte(pte_addr);
      ppn = pte[PTE_PPN_LSB+:PPN_W];
      if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || pte[63:PTE_RESERVED_LSB] != 0) return resp;
      if (pte[PTE_R] || pte[PTE_X]) begin
        // Hardware does not set A, so a leaf without it faults
        if (!pte[PTE_A]) return resp;
        if ((ppn & ((PPN_W'(1) << (VPN_PART_W * level)) - 1)) != 0) return resp;
        resp.fault = 1'b0;
        resp.level = 2'(level);
        resp.ppn = ppn;
        resp.g = pte[PTE_G];
        resp.u = pte[PTE_U];
        resp.x = pte[PTE_X];
        resp.r = pte[PTE_R];
        return resp;
      end
      table_addr = longint'(ppn) << PAGE_OFF_W;
    end
    return resp;
  endfunction

  task automatic accept(l2tlb_req_t req);
    int id;
    id = int'(req.id);
    if (walks[id].valid) $error("lk_l2tlb_bfm: request ID %0d already outstanding", id);
    walks[id].valid = 1'b1;
    walks[id].due = cycle + longint'(latency) - 1 + (jitter > 0 ? longint'(next_random()) % (longint'(jitter) + 1) : 64'd0);
    if (forced_fault.exists(longint'(req.vpn))) begin
      walks[id].resp = '0;
      walks[id].resp.fault = 1'b1;
      forced_fault.delete(longint'(req.vpn));
    end else if (!root_of_asid.exists(int'(req.asid))) begin
      $error("lk_l2tlb_bfm: request for ASID %0d, which no Sv39 satp write named", req.asid);
      walks[id].resp = '0;
      walks[id].resp.fault = 1'b1;
    end else begin
      walks[id].resp = walk(req.vpn, root_of_asid[int'(req.asid)]);
    end
    walks[id].resp.id = req.id;
  endtask

  // One response a cycle, a random one when both are due
  function automatic bit walk_ready(logic [L2TLB_ID_W-1:0] id);
    return walks[id].valid && walks[id].due <= cycle;
  endfunction

  function automatic int pick_walk();
    int count;
    int skip;
    int choice;
    count = 0;
    foreach (walks[i]) count += int'(walk_ready(L2TLB_ID_W'(i)));
    if (count == 0) return NO_WALK;

    skip   = int'(next_random() % 32'(count));
    choice = NO_WALK;
    foreach (walks[i]) begin
      if (walk_ready(L2TLB_ID_W'(i))) begin
        if (skip == 0 && choice == NO_WALK) choice = i;
        skip--;
      end
    end
    foreach (walks[i]) begin
      if (walks[i].valid && i != choice && walks[i].due < walks[choice].due) reordered++;
    end
    return choice;
  endfunction

  initial begin
    string path;
    int seed;
    latency = ITLB_LAT;
    jitter = JITTER;
    req_stall_pct = REQ_STALL_PCT;
    rng_state = SEED == 0 ? 32'h1 : 32'(SEED);
    void'($value$plusargs("ITLB_LAT=%d", latency));
    void'($value$plusargs("TLB_JITTER=%d", jitter));
    void'($value$plusargs("TLB_REQ_STALL=%d", req_stall_pct));
    reset_traffic = $test$plusargs("RESET_TRAFFIC");
    if ($value$plusargs("TLB_SEED=%d", seed) && seed != 0) rng_state = 32'(seed);
    if (latency < 1) $fatal(1, "lk_l2tlb_bfm: ITLB_LAT must be at least 1");
    path = IMAGE;
    void'($value$plusargs("IMAGE=%s", path));
    if (path != "") load(path);
    served = 0;
    faults = 0;
    reordered = 0;
    cycle = 0;
    foreach (walks[i]) walks[i].valid = 1'b0;
    rule_requests = 0;
    rule_beside_named = 0;
    rule_beside_leaf = 0;
    rule_errors = 0;
    rule_spared = 0;
    rule_clear();

    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        // The IFU withdraws its request from the second reset cycle, a register after i_rst_n
        if (reset_seen && i_req_valid) $error("lk_l2tlb_bfm: request during reset");
        reset_seen = 1;
        foreach (walks[i]) walks[i].valid = 1'b0;
        rule_clear();
        req_waiting <= 1'b0;
        req_ready_q <= 1'b0;
        resp_valid_q <= 1'b0;
        resp_q <= '0;
      end else begin
        int pick;
        reset_seen = 0;
        cycle++;

        // request stays put until taken
        if (req_waiting && (!i_req_valid || i_req != req_held))
          $error("lk_l2tlb_bfm: request changed or dropped before ready");

        // Page rule: the response on the port in this cycle counts, and so do sfence.vma and
        // satp writes of this cycle. A request is judged in the cycle it is raised.
        if (PAGE_RULE) begin
          if (resp_valid_q) rule_response(resp_q);
          // The miss behind a request on the port was taken a cycle earlier, so an sfence.vma
          // in the cycle the request is raised or while it waits drops it as well
          if (i_req_valid && !req_waiting) req_dropped = 1'b0;
          if (sfence_seen && i_req_valid) req_dropped = 1'b1;
          if (sfence_seen) begin
            foreach (named[i]) named[i].dropped = 1'b1;
            if (held_leaf.valid && !sfence_names(sfence_op, held_leaf)) rule_spared++;
            else held_leaf.valid = 1'b0;
          end
          if (satp_seen) held_leaf.valid = 1'b0;
          sfence_seen = 1'b0;
          satp_seen   = 1'b0;
          if (i_req_valid && !req_waiting) rule_request(i_req);
          if (i_req_valid && req_ready_q) begin
            named[int'(i_req.id)] = '{
                valid: 1'b1,
                dropped: req_dropped,
                vpn: i_req.vpn,
                asid: i_req.asid
            };
          end
        end
        if (i_req_valid && req_ready_q) accept(i_req);
        req_waiting <= i_req_valid && !req_ready_q;
        req_held <= i_req;

        pick = pick_walk();
        if (pick != NO_WALK) begin
          resp_q <= walks[pick].resp;
          resp_valid_q <= 1'b1;
          walks[pick].valid = 1'b0;
          served++;
          faults += int'(walks[pick].resp.fault);
        end else begin
          resp_valid_q <= 1'b0;
        end

        req_ready_q <= !chance(req_stall_pct);
      end
    end
  end

  final begin
    if (PAGE_RULE) begin
      $display(
          "lk_l2tlb_bfm: page rule judged %0d requests, %0d beside an outstanding one, %0d beside a held leaf, %0d broke it; %0d held leaves kept past an sfence.vma that did not name them",
          rule_requests, rule_beside_named, rule_beside_leaf, rule_errors, rule_spared);
      if (rule_requests > 1 && rule_beside_leaf + rule_beside_named == 0)
        $error("lk_l2tlb_bfm: no request was judged against a held leaf or a live request");
    end
  end

endmodule
