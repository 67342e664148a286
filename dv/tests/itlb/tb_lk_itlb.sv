// lk_itlb testbench with its own Sv39 page table, L2 TLB and PMP model

module tb_lk_itlb;
  import lk_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FILL_GRACE = 2;
  localparam int AGENTS = 2;
  localparam int AGENT_FETCHES = 400;
  localparam int MAX_L2_LAT = 12;
  localparam int MAX_PRINTED_PER_KEY = 4;

  // Fewer would mean the traffic went wrong, not that the ITLB is right
  localparam int MIN_CHECKS = 20000;
  localparam int MIN_HITS = 3000;
  localparam int MIN_FILLS = 300;
  localparam int MIN_SFENCE = 40;
  localparam int MIN_SAME_CYCLE_DROPS = 5;
  localparam int MIN_PAGE_FAULTS = 200;
  localparam int MIN_ACCESS_FAULTS = 200;
  localparam int MIN_RULE_JOINS = 8;
  localparam int MIN_RULE_SAME_CYCLE = 5;
  localparam int RULE_WAIT_LIMIT = 2000;
  localparam int MIN_VICTIM_FILLS = 40;
  localparam int MIN_HOLE_FILLS = 3;
  localparam int MIN_OVERLAP_FILLS = 1;
  localparam int MIN_REFETCHES = 10;
  localparam int MIN_HELD_JOINS = 10;
  localparam int MIN_MISALIGNED_EACH = 1;
  localparam int MIN_MISALIGNED_WALKED = 4;
  localparam int MIN_MISALIGNED_CLEARED = 12;

  // A fault record answers from the cycle after its response
  localparam int RECORD_GRACE = 1;

  // Replacement phase: pages past the 32 entries, and the entries an sfence empties
  localparam int REPLACE_PAGES = 96;
  localparam int REPLACE_ROUNDS = 48;
  localparam logic [VPN_W-1:0] REPLACE_VPN = 27'h03000;

  // Page table: ASIDs and leaves
  localparam logic [ASID_W-1:0] ASID_A = 16'd5;
  localparam logic [ASID_W-1:0] ASID_B = 16'd6;
  localparam logic [PPN_W-1:0] RAM_PPN = 44'h80000;

  typedef struct {
    logic [ASID_W-1:0] asid;
    logic              g;
    int                level;
    logic [VPN_W-1:0]  vpn;
    logic [PPN_W-1:0]  ppn;
    logic              u;
    logic              x;
    int                cycle;
  } entry_t;

  typedef struct {
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    bit                fresh;
    int                cycle;
    int                misaligned_level;
  } fault_rec_t;

  typedef struct {
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
  } miss_rec_t;

  typedef struct {
    logic [L2TLB_ID_W-1:0] id;
    logic [VPN_W-1:0]      vpn;
    logic [ASID_W-1:0]     asid;
    int                    due;
    bit                    dropped;
  } l2_pending_t;

  logic clk;
  logic rst_n;
  logic csr_valid;
  csr_write_t csr;
  priv_e priv;
  redirect_t redirect;
  logic satp_sv39;
  logic sv39;
  tlb_lookup_t [ITLB_PORTS-1:0] lookup;
  tlb_result_t [ITLB_PORTS-1:0] result;
  tlb_miss_t miss;
  logic miss_ready;
  logic l2_req_valid;
  logic l2_req_ready;
  l2tlb_req_t l2_req;
  logic l2_resp_valid;
  l2tlb_resp_t l2_resp;
  logic ev_miss;

  lk_itlb u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_csr_valid    (csr_valid),
      .i_csr          (csr),
      .i_priv         (priv),
      .i_redirect     (redirect),
      .o_satp_sv39    (satp_sv39),
      .o_sv39         (sv39),
      .i_lookup       (lookup),
      .o_result       (result),
      .i_miss         (miss),
      .o_miss_ready   (miss_ready),
      .o_l2_req_valid (l2_req_valid),
      .i_l2_req_ready (l2_req_ready),
      .o_l2_req       (l2_req),
      .i_l2_resp_valid(l2_resp_valid),
      .i_l2_resp      (l2_resp),
      .o_ev_miss      (ev_miss)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // Page table contents, one leaf per VPN and ASID
  entry_t leaves[$];
  logic [VPN_W-1:0] fault_vpns[$];
  logic [VPN_W-1:0] pool[$];

  // Reference state
  logic [3:0] satp_mode;
  logic [ASID_W-1:0] satp_asid;
  logic [7:0] pmpcfg[PMP_ENTRIES];
  logic [53:0] pmpaddr[PMP_ENTRIES];
  entry_t slots[ITLB_ENTRIES];
  bit slot_valid[ITLB_ENTRIES];
  int victim;
  entry_t replaced[$];
  logic [VPN_W-1:0] evicted[$];
  fault_rec_t records[$];
  l2_pending_t pending[$];
  int cycle;
  int reset_cycles;
  int priv_changed;
  int errors;
  int err_by_key[string];
  int hit_by_kind[string];
  int must_hits;
  int checks;
  int hits;
  int fills;
  int sfences;
  int same_cycle_drops;
  int page_faults;
  int access_faults;
  int ev_count;
  int req_count;
  int accepted_unsent;
  miss_rec_t unsent[$];
  bit req_held_prev;
  int rule_requests;
  int rule_joins;
  int rule_same_cycle;
  int rule_errors;
  int victim_fills;
  int hole_fills;
  int overlap_fills;
  int refetches;
  int held_joins;
  int misaligned_responses[3];
  int misaligned_first_hits[3];
  int misaligned_uncovered;
  int misaligned_cleared;

  // A miss presented with the response that fills its page
  logic [VPN_W-1:0] shadow_vpn;
  bit shadow_armed;
  bit shadow_live;
  int resp_seen[AGENTS];
  bit in_sfence_cycle;

  // Stimulus controls
  priv_e priv_list[3] = '{PRIV_M, PRIV_S, PRIV_U};
  bit sfence_all_req;
  bit redirect_req;
  redirect_t redirect_next;
  int l2_ready_pct;
  int sfence_pct;
  int same_cycle_pct;
  bit quiet;
  bit l2_hold;
  tlb_lookup_t agent_lookup[ITLB_PORTS];
  tlb_miss_t agent_miss[AGENTS];
  bit agent_miss_done[AGENTS];
  logic [VPN_W-1:0] locked[AGENTS];
  bit lock_valid[AGENTS];

  function automatic void fail(string key, string msg);
    errors++;
    if (err_by_key.exists(key)) err_by_key[key]++;
    else err_by_key[key] = 1;
    if (err_by_key[key] <= MAX_PRINTED_PER_KEY) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit covers(int level, logic [VPN_W-1:0] base, logic [VPN_W-1:0] vpn);
    return (base >> (9 * level)) == (vpn >> (9 * level));
  endfunction

  function automatic logic [PPN_W-1:0] leaf_ppn(entry_t e, logic [VPN_W-1:0] vpn);
    logic [PPN_W-1:0] mask;
    mask = (44'd1 << (9 * e.level)) - 1;
    return (e.ppn & ~mask) | ({17'd0, vpn} & mask);
  endfunction

  // PMA and PMP on one physical page
  function automatic bit pma_ok(logic [PPN_W-1:0] ppn);
    logic [PADDR_W-1:0] pa;
    pa = {ppn, 12'd0};
    for (int r = 0; r < PMA_REGIONS; r++)
    if (pa >= PMA_BASE[r] && pa < PMA_BASE[r] + PMA_SIZE[r]) return 1;
    return 0;
  endfunction

  function automatic bit pmp_ok(logic [PPN_W-1:0] ppn, priv_e mode);
    logic [57:0] lo;
    logic [57:0] hi;
    logic [57:0] pa;
    int ones;
    pa = {2'b00, ppn, 12'd0};
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      case (pmpcfg[i][4:3])
        2'd1: begin
          lo = (i == 0) ? 58'd0 : {2'b00, pmpaddr[i-1], 2'b00};
          hi = {2'b00, pmpaddr[i], 2'b00};
        end
        2'd3: begin
          ones = 0;
          while (ones < 54 && pmpaddr[i][ones]) ones++;
          lo = {2'b00, pmpaddr[i] & ~((54'd1 << ones) - 1), 2'b00};
          hi = lo + (58'd1 << (ones + 3));
        end
        default: continue;
      endcase
      if (pa >= lo && pa < hi) begin
        if (mode == PRIV_M && !pmpcfg[i][7]) return 1;
        return pmpcfg[i][2];
      end
    end
    return mode == PRIV_M;
  endfunction

  // Expected lookup outcome: must_hit, may_hit, ppn, fault
  typedef struct {
    bit               must_hit;
    bit               may_hit;
    bit               check_ppn;
    logic [PPN_W-1:0] ppn;
    fault_e           fault;
    string            what;
    int               misaligned_level;
    bit               first_cycle;
  } expect_t;

  function automatic expect_t expect_lookup(tlb_lookup_t l);
    expect_t x;
    x = '{
        must_hit: 0,
        may_hit: 0,
        check_ppn: 0,
        ppn: '0,
        fault: FAULT_NONE,
        what: "miss",
        misaligned_level: 0,
        first_cycle: 0
    };
    if (!l.valid) return x;

    // Translation off
    if (satp_mode != 4'd8 || priv == PRIV_M) begin
      x.must_hit = 1;
      x.may_hit = 1;
      x.what = "bare";
      x.ppn = {17'd0, l.vpn};
      if (l.va_hi) x.fault = FAULT_ACCESS;
      else if (!pma_ok(x.ppn) || !pmp_ok(x.ppn, priv)) x.fault = FAULT_ACCESS;
      else x.check_ppn = 1;
      return x;
    end

    // Sv39
    if (l.va_hi != l.vpn[VPN_W-1]) begin
      x.must_hit = 1;
      x.may_hit = 1;
      x.fault = FAULT_PAGE;
      x.what = "non-canonical";
      return x;
    end
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      if (slot_valid[i] && entry_covers(slots[i], l.vpn, satp_asid)) begin
        leaf_expect(slots[i], l.vpn, x);
        x.must_hit = cycle >= slots[i].cycle + FILL_GRACE;
        return x;
      end
    end

    // An entry being replaced still answers in the install cycle
    foreach (replaced[i]) begin
      if (cycle <= replaced[i].cycle + 1 && entry_covers(replaced[i], l.vpn, satp_asid)) begin
        leaf_expect(replaced[i], l.vpn, x);
        x.what = {x.what, " being replaced"};
        return x;
      end
    end

    foreach (records[i]) begin
      if (records[i].vpn == l.vpn && records[i].asid == satp_asid) begin
        x.may_hit = 1;
        x.must_hit = records[i].fresh && (cycle >= records[i].cycle + RECORD_GRACE);
        x.fault = FAULT_PAGE;
        x.misaligned_level = records[i].misaligned_level;
        x.first_cycle = cycle == records[i].cycle + RECORD_GRACE;
        if (x.misaligned_level != 0)
          x.what = $sformatf("misaligned level %0d record", x.misaligned_level);
        else x.what = "fault record";
        return x;
      end
    end
    return x;
  endfunction

  function automatic void leaf_expect(entry_t e, logic [VPN_W-1:0] vpn, inout expect_t x);
    x.may_hit = 1;
    x.ppn = leaf_ppn(e, vpn);
    x.what = $sformatf("leaf level %0d asid %0d g %0d", e.level, e.asid, e.g);
    if (!e.x || (priv == PRIV_U && !e.u) || (priv == PRIV_S && e.u)) x.fault = FAULT_PAGE;
    else if (!pma_ok(x.ppn) || !pmp_ok(x.ppn, priv)) x.fault = FAULT_ACCESS;
    else x.check_ppn = 1;
  endfunction

  // A superpage leaf whose PPN is not aligned to its size
  function automatic bit misaligned(l2tlb_resp_t r);
    logic [PPN_W-1:0] mask;
    mask = (44'd1 << (9 * int'(r.level))) - 1;
    return !r.fault && r.level != 2'd0 && (r.ppn & mask) != '0;
  endfunction

  // Replacement: the overlapping entry, else the lowest invalid one, else the victim counter
  function automatic bit overlaps(entry_t a, entry_t b);
    int level;
    level = (a.level > b.level) ? a.level : b.level;
    return (a.g || b.g || a.asid == b.asid) && covers(level, a.vpn, b.vpn);
  endfunction

  function automatic int choose_slot(entry_t e);
    for (int i = 0; i < ITLB_ENTRIES; i++) if (slot_valid[i] && overlaps(slots[i], e)) return i;
    for (int i = 0; i < ITLB_ENTRIES; i++) if (!slot_valid[i]) return i;
    return victim;
  endfunction

  function automatic void install(entry_t e);
    int slot;
    bit overlap;
    bit higher_valid;
    slot = choose_slot(e);
    overlap = slot_valid[slot] && overlaps(slots[slot], e);
    higher_valid = 0;
    for (int i = slot + 1; i < ITLB_ENTRIES; i++) if (slot_valid[i]) higher_valid = 1;

    if (overlap) overlap_fills++;
    else if (slot_valid[slot]) begin
      victim = (victim + 1) % ITLB_ENTRIES;
      victim_fills++;
    end else if (higher_valid) hole_fills++;

    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      if (slot_valid[i] && (i == slot || overlaps(slots[i], e))) begin
        entry_t old;
        old = slots[i];
        old.cycle = cycle;
        replaced.push_back(old);
        if (!overlap) evicted.push_back(old.vpn);
        slot_valid[i] = 0;
      end
    end
    slots[slot] = e;
    slot_valid[slot] = 1;
  endfunction

  // Page-table walk of the L2 model
  function automatic l2tlb_resp_t walk(l2_pending_t p);
    l2tlb_resp_t r;
    r = '0;
    r.id = p.id;
    r.fault = 1'b1;
    foreach (leaves[i]) begin
      if ((leaves[i].g || leaves[i].asid == p.asid) && covers(
              leaves[i].level, leaves[i].vpn, p.vpn
          )) begin
        r.fault = 1'b0;
        r.level = 2'(leaves[i].level);
        r.ppn = leaves[i].ppn;
        r.g = leaves[i].g;
        r.u = leaves[i].u;
        r.x = leaves[i].x;
        r.r = 1'b1;
        return r;
      end
    end
    return r;
  endfunction

  // Any redirect clears the fault records. One set at the same edge may still answer.
  function automatic void clear_records();
    fault_rec_t keep[$];
    foreach (records[i]) begin
      if (records[i].cycle == cycle) begin
        records[i].fresh = 0;
        keep.push_back(records[i]);
      end
    end
    records = keep;
  endfunction

  function automatic void apply_sfence(sfence_t s);
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      entry_t e;
      bit hit_addr;
      bit hit_asid;
      e = slots[i];
      hit_addr = !s.addr_valid || covers(e.level, e.vpn, s.addr[38:12]);
      hit_asid = !s.asid_valid || (!e.g && e.asid == s.asid);
      if (hit_addr && hit_asid) slot_valid[i] = 0;
    end
    clear_records();
    foreach (pending[i]) pending[i].dropped = 1;
  endfunction

  function automatic void write_csr_model(csr_write_t w);
    if (w.addr == CSR_SATP) begin
      satp_mode = w.data[63:60];
      satp_asid = w.data[59:44];
    end else if (w.addr == CSR_PMPCFG0 || w.addr == CSR_PMPCFG0 + 12'd2) begin
      for (int k = 0; k < 8; k++) begin
        int i;
        i = (w.addr == CSR_PMPCFG0) ? k : k + 8;
        if (!pmpcfg[i][7]) pmpcfg[i] = w.data[8*k+:8];
      end
    end else if (w.addr >= CSR_PMPADDR0 && w.addr < CSR_PMPADDR0 + PMP_ENTRIES) begin
      int i;
      bit lock_by_next;
      i = int'(w.addr - CSR_PMPADDR0);
      lock_by_next = (i + 1 < PMP_ENTRIES) && pmpcfg[i+1][7] && (pmpcfg[i+1][4:3] == 2'd1);
      if (!pmpcfg[i][7] && !lock_by_next) pmpaddr[i] = w.data[53:0];
    end
  endfunction

  function automatic void reset_model();
    satp_mode = 4'd0;
    satp_asid = '0;
    foreach (pmpcfg[i]) begin
      pmpcfg[i]  = '0;
      pmpaddr[i] = '0;
    end
    foreach (slot_valid[i]) slot_valid[i] = 0;
    victim = 0;
    replaced.delete();
    evicted.delete();
    records.delete();
    pending.delete();
    accepted_unsent = 0;
    unsent.delete();
    req_held_prev = 0;
  endfunction

  // One request per page: a page that a live request names or a held entry covers, counting
  // the response of this cycle and an entry in its install cycle, is never requested
  function automatic bit entry_covers(entry_t e, logic [VPN_W-1:0] vpn, logic [ASID_W-1:0] asid);
    return (e.g || e.asid == asid) && covers(e.level, e.vpn, vpn);
  endfunction

  function automatic bit response_now(output entry_t e);
    if (!l2_resp_valid || in_sfence_cycle || misaligned(l2_resp)) return 0;
    foreach (pending[i]) begin
      if (pending[i].id == l2_resp.id && !pending[i].dropped && !l2_resp.fault) begin
        e = '{
            asid: pending[i].asid,
            g: l2_resp.g,
            level: int'(l2_resp.level),
            vpn: pending[i].vpn,
            ppn: l2_resp.ppn,
            u: l2_resp.u,
            x: l2_resp.x,
            cycle: cycle
        };
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit under_misaligned_response(logic [VPN_W-1:0] vpn);
    if (!l2_resp_valid || in_sfence_cycle || !misaligned(l2_resp)) return 0;
    return covers(int'(l2_resp.level), pending_vpn_of(l2_resp.id), vpn);
  endfunction

  function automatic string page_taken(logic [VPN_W-1:0] vpn, logic [ASID_W-1:0] asid);
    entry_t e;
    foreach (pending[i]) begin
      if (!pending[i].dropped && pending[i].vpn == vpn && pending[i].asid == asid)
        return $sformatf("request ID %0d names it", pending[i].id);
    end
    if (response_now(e) && entry_covers(e, vpn, asid))
      return $sformatf("the response of this cycle fills VPN %h level %0d", e.vpn, e.level);
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      if (slot_valid[i] && entry_covers(slots[i], vpn, asid))
        return $sformatf("entry %0d (VPN %h level %0d) holds it", i, slots[i].vpn, slots[i].level);
    end
    foreach (replaced[i]) begin
      if (cycle <= replaced[i].cycle + 1 && entry_covers(replaced[i], vpn, asid))
        return $sformatf(
            "the replaced entry of VPN %h is valid until its install", replaced[i].vpn
        );
    end
    return "";
  endfunction

  // Monitor: results, requests, responses, CSR and sfence effects
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    // The ITLB is in reset a cycle after rst_n: the request is low from the second cycle with
    // rst_n low through the first with it high
    if (!rst_n) begin
      if (reset_cycles >= 1 && l2_req_valid !== 1'b0) fail("reset", "o_l2_req_valid high in reset");
      reset_cycles++;
      reset_model();
    end else if (reset_cycles > 0) begin
      if (l2_req_valid !== 1'b0) fail("reset", "o_l2_req_valid high in the last cycle of reset");
      reset_cycles = 0;
      reset_model();
    end else begin
      // Mode outputs
      if (satp_sv39 !== (satp_mode == 4'd8))
        fail("satp_sv39", $sformatf("o_satp_sv39 %b, satp mode %0d", satp_sv39, satp_mode));
      if (cycle > priv_changed + 1 && sv39 !== (satp_mode == 4'd8 && priv != PRIV_M))
        fail("sv39", $sformatf("o_sv39 %b, satp mode %0d priv %0d", sv39, satp_mode, priv));

      while (replaced.size() != 0 && cycle > replaced[0].cycle + 1) void'(replaced.pop_front());

      // Lookup results
      in_sfence_cycle = redirect.valid && redirect.kind == RD_SFENCE;
      if (cycle > priv_changed + 1 && !in_sfence_cycle) begin
        for (int p = 0; p < ITLB_PORTS; p++) begin
          expect_t x;
          string   where;
          x = expect_lookup(lookup[p]);
          where = $sformatf(
              "port %0d va_hi %b vpn %h (%s, priv %0d, asid %0d)",
              p,
              lookup[p].va_hi,
              lookup[p].vpn,
              x.what,
              priv,
              satp_asid
          );
          checks++;
          if (result[p].hit === 1'b1) begin
            hits++;
            if (hit_by_kind.exists(x.what)) hit_by_kind[x.what]++;
            else hit_by_kind[x.what] = 1;
            if (x.must_hit) must_hits++;
            if (!x.may_hit) fail({"hit ", x.what}, {where, ": hit, expected a miss"});
            else begin
              if (result[p].fault !== x.fault)
                fail({"fault ", x.what}, $sformatf(
                     "%s: fault %s, expected %s", where, result[p].fault.name(), x.fault.name()));
              if (x.check_ppn && result[p].ppn !== x.ppn)
                fail({"ppn ", x.what}, $sformatf(
                     "%s: ppn %h, expected %h", where, result[p].ppn, x.ppn));
              if (x.fault == FAULT_PAGE) page_faults++;
              if (x.fault == FAULT_ACCESS) access_faults++;
              if (x.first_cycle && x.misaligned_level != 0 && result[p].fault === FAULT_PAGE)
                misaligned_first_hits[x.misaligned_level]++;
            end
          end else if (result[p].hit === 1'b0) begin
            if (x.must_hit) fail({"miss ", x.what}, {where, ": miss, expected a hit"});
          end else begin
            fail("x", {where, ": hit unknown"});
          end
        end
      end

      // Miss accepted
      if (miss.valid && miss_ready === 1'b1) begin
        string taken;
        bit queued;
        taken  = page_taken(miss.vpn, satp_asid);
        queued = 0;
        foreach (unsent[i])
        if (unsent[i].vpn == miss.vpn && unsent[i].asid == satp_asid) queued = 1;
        if (l2_req_valid === 1'b1 && l2_req.vpn == miss.vpn && l2_req.asid == satp_asid) queued = 1;
        if (taken != "" || queued) begin
          entry_t filled;
          rule_joins++;
          if (response_now(filled) && entry_covers(filled, miss.vpn, satp_asid)) rule_same_cycle++;
        end else begin
          unsent.push_back('{vpn: miss.vpn, asid: satp_asid});
          if (under_misaligned_response(miss.vpn)) misaligned_uncovered++;
        end
        if (shadow_live && miss.vpn == shadow_vpn) begin
          shadow_live  = 0;
          shadow_armed = 0;
        end
        accepted_unsent = unsent.size();
        for (int a = 0; a < AGENTS; a++)
        if (agent_miss[a].valid && agent_miss[a].vpn == miss.vpn) agent_miss_done[a] = 1;
      end

      // L2 request
      if (ev_miss === 1'b1) ev_count++;
      if (l2_req_valid === 1'b1 && !req_held_prev) begin
        string taken;
        rule_requests++;
        taken = page_taken(l2_req.vpn, l2_req.asid);
        if (taken != "") begin
          rule_errors++;
          fail("page rule", $sformatf(
               "L2 request for VPN %h ASID %0d while %s", l2_req.vpn, l2_req.asid, taken));
        end
      end
      req_held_prev = l2_req_valid === 1'b1 && !l2_req_ready;
      if (l2_req_valid === 1'b1 && l2_req_ready) begin
        l2_pending_t p;
        int match;
        req_count++;
        match = -1;
        foreach (unsent[i]) if (match < 0 && unsent[i].vpn == l2_req.vpn) match = i;
        if (match < 0)
          fail("request", $sformatf("L2 request for VPN %h without a miss", l2_req.vpn));
        else unsent.delete(match);
        accepted_unsent = unsent.size();
        foreach (pending[i])
        if (pending[i].id == l2_req.id)
          fail("request", $sformatf("request ID %0d reused while outstanding", l2_req.id));
        if (pending.size() >= 2) fail("request", "more than two requests outstanding");
        if (l2_req.asid !== satp_asid)
          fail("request", $sformatf("request ASID %0d, satp ASID %0d", l2_req.asid, satp_asid));
        p.id = l2_req.id;
        p.vpn = l2_req.vpn;
        p.asid = l2_req.asid;
        p.due = cycle + $urandom_range(MAX_L2_LAT, 1);
        p.dropped = 0;
        pending.push_back(p);
      end

      // L2 response
      if (l2_resp_valid) begin
        int idx;
        idx = -1;
        foreach (pending[i]) if (pending[i].id == l2_resp.id) idx = i;
        if (idx < 0) begin
          fail("tb", "response without request");
        end else begin
          l2_pending_t p;
          p = pending[idx];
          pending.delete(idx);

          // How many fault records the ITLB keeps is open, so only the newest must answer
          foreach (records[i]) records[i].fresh = 0;
          for (int a = 0; a < AGENTS; a++) if (lock_valid[a] && locked[a] == p.vpn) resp_seen[a]++;
          if (in_sfence_cycle) same_cycle_drops++;
          else if (!p.dropped) begin
            if (l2_resp.fault || misaligned(l2_resp)) begin
              fault_rec_t r;
              r.vpn = p.vpn;
              r.asid = p.asid;
              r.fresh = 1;
              r.cycle = cycle;
              r.misaligned_level = l2_resp.fault ? 0 : int'(l2_resp.level);
              records.push_back(r);
              if (r.misaligned_level != 0) misaligned_responses[r.misaligned_level]++;
            end else begin
              entry_t e;
              e.asid = p.asid;
              e.g = l2_resp.g;
              e.level = int'(l2_resp.level);
              e.vpn = p.vpn;
              e.ppn = l2_resp.ppn;
              e.u = l2_resp.u;
              e.x = l2_resp.x;
              e.cycle = cycle;
              install(e);
              fills++;
            end
          end
        end
      end

      // Updates seen at this edge take effect in the next cycle
      if (in_sfence_cycle) begin
        sfences++;
        apply_sfence(redirect.sfence);
      end else if (redirect.valid) begin
        clear_records();
      end
      if (csr_valid) write_csr_model(csr);
    end
  end

  // L2 TLB, rename-side sfence and the shared miss port
  always @(posedge clk) begin
    #1;
    l2_resp_valid = 1'b0;
    l2_resp = '0;
    redirect = '0;
    miss = '0;
    l2_req_ready = ($urandom_range(99) < l2_ready_pct);
    if (rst_n && sfence_all_req) begin
      redirect.valid = 1'b1;
      redirect.src   = SRC_BE;
      redirect.kind  = RD_SFENCE;
      redirect.priv  = priv;
      sfence_all_req = 0;
    end else if (rst_n && redirect_req) begin
      redirect = redirect_next;
      redirect.priv = priv;
      redirect_req = 0;
    end else if (rst_n) begin
      int due[$];
      due.delete();
      foreach (pending[i]) if (cycle >= pending[i].due && !l2_hold) due.push_back(i);
      if (due.size() != 0) begin
        int pick;
        pick = due[$urandom_range(due.size()-1)];
        l2_resp_valid = 1'b1;
        l2_resp = walk(pending[pick]);
        if (!quiet && $urandom_range(99) < same_cycle_pct && accepted_unsent == 0 && !l2_req_valid)
          redirect = make_sfence();
      end else if (!quiet && $urandom_range(
              999
          ) < sfence_pct && accepted_unsent == 0 && !l2_req_valid) begin
        redirect = make_sfence();
      end
      if (!redirect.valid && shadow_armed && !shadow_live && l2_resp_valid && !l2_resp.fault &&
          covers(
              int'(l2_resp.level), pending_vpn_of(l2_resp.id), shadow_vpn
          )) begin
        shadow_live = 1;
      end
      if (!redirect.valid && shadow_live) begin
        miss = '{valid: 1'b1, vpn: shadow_vpn};
      end else if (!redirect.valid) begin
        for (int a = 0; a < AGENTS; a++) begin
          if (agent_miss[a].valid && !agent_miss_done[a]) begin
            miss = agent_miss[a];
            break;
          end
        end
      end
    end
    for (int p = 0; p < ITLB_PORTS; p++) lookup[p] = agent_lookup[p];
  end

  function automatic logic [VPN_W-1:0] pending_vpn_of(logic [L2TLB_ID_W-1:0] id);
    foreach (pending[i]) if (pending[i].id == id) return pending[i].vpn;
    return '0;
  endfunction

  function automatic redirect_t make_sfence();
    redirect_t r;
    r = '0;
    r.valid = 1'b1;
    r.src = SRC_BE;
    r.kind = RD_SFENCE;
    r.priv = priv;
    r.sfence.addr_valid = $urandom_range(1);
    r.sfence.addr = {25'd0, pool[$urandom_range(pool.size()-1)], 12'h123};
    r.sfence.asid_valid = $urandom_range(1);
    r.sfence.asid = $urandom_range(1) ? ASID_A : ASID_B;
    return r;
  endfunction

  // Page table used by the Sv39 phases
  task automatic build_page_table();
    entry_t e;
    leaves.delete();
    pool.delete();
    fault_vpns.delete();
    e = '{asid: ASID_A, g: 0, level: 0, vpn: '0, ppn: '0, u: 0, x: 1, cycle: 0};

    // 4 KiB pages of both ASIDs, some user, some without X, one outside the PMA
    for (int k = 0; k < 8; k++) begin
      e.asid = ASID_A;
      e.vpn = 27'h00100 + k;
      e.ppn = RAM_PPN + 44'h100 + k;
      e.u = (k % 3 == 1);
      e.x = (k != 5);
      leaves.push_back(e);
      e.asid = ASID_B;
      e.ppn = RAM_PPN + 44'h200 + k;
      e.u = (k % 3 == 2);
      e.x = (k != 6);
      leaves.push_back(e);
      pool.push_back(27'h00100 + k);
    end
    e.asid = ASID_A;
    e.vpn = 27'h00120;
    e.ppn = 44'h3000;
    e.u = 0;
    e.x = 1;
    leaves.push_back(e);
    pool.push_back(e.vpn);

    // A global page
    e.g   = 1;
    e.vpn = 27'h00140;
    e.ppn = RAM_PPN + 44'h300;
    leaves.push_back(e);
    pool.push_back(e.vpn);
    e.g = 0;

    // 2 MiB pages, one per ASID
    e.level = 1;
    e.asid = ASID_A;
    e.vpn = 27'h00400;
    e.ppn = RAM_PPN + 44'h400;
    e.u = 0;
    leaves.push_back(e);
    e.asid = ASID_B;
    e.ppn = RAM_PPN + 44'h600;
    e.u = 1;
    leaves.push_back(e);
    pool.push_back(27'h00400);
    pool.push_back(27'h00537);

    // 1 GiB pages, in the upper half of the address space
    e.level = 2;
    e.asid = ASID_A;
    e.vpn = 27'h7fc0000;
    e.ppn = RAM_PPN;
    e.u = 0;
    leaves.push_back(e);
    e.asid = ASID_B;
    e.u = 1;
    leaves.push_back(e);
    pool.push_back(27'h7fc0000);
    pool.push_back(27'h7fd2345);

    // Superpages whose PPN is not aligned to their size
    e.level = 1;
    e.vpn = 27'h00800;
    e.asid = ASID_A;
    e.ppn = RAM_PPN + 44'h801;
    e.u = 0;
    leaves.push_back(e);
    e.asid = ASID_B;
    e.ppn = RAM_PPN + 44'ha10;
    e.u = 1;
    leaves.push_back(e);
    pool.push_back(27'h00800);
    pool.push_back(27'h00955);

    // The 1 GiB leaf of ASID A is 2 MiB aligned, so only its upper PPN bits are wrong
    e.level = 2;
    e.vpn = 27'h7f80000;
    e.asid = ASID_A;
    e.ppn = RAM_PPN + 44'h40200;
    e.u = 0;
    leaves.push_back(e);
    e.asid = ASID_B;
    e.ppn = RAM_PPN + 44'h40003;
    e.u = 1;
    leaves.push_back(e);
    pool.push_back(27'h7f80000);
    pool.push_back(27'h7f9abcd);

    // Unmapped pages give an L2 fault
    for (int k = 0; k < 3; k++) begin
      fault_vpns.push_back(27'h00180 + k);
      pool.push_back(27'h00180 + k);
    end

    // Pages for the replacement phase, outside the pool
    e.level = 0;
    e.asid = ASID_A;
    e.u = 0;
    e.x = 1;
    for (int k = 0; k < REPLACE_PAGES; k++) begin
      e.vpn = REPLACE_VPN + 27'(k);
      e.ppn = RAM_PPN + 44'h3000 + 44'(k);
      leaves.push_back(e);
    end
  endtask

  function automatic bit same_leaf(logic [VPN_W-1:0] a, logic [VPN_W-1:0] b);
    foreach (leaves[i])
    if (covers(leaves[i].level, leaves[i].vpn, a) && covers(leaves[i].level, leaves[i].vpn, b))
      return 1;
    return a == b;
  endfunction

  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic write_csr(logic [11:0] addr, logic [63:0] data);
    csr_valid = 1'b1;
    csr.addr  = addr;
    csr.data  = data;
    step();
    csr_valid = 1'b0;
  endtask

  task automatic set_priv(priv_e p);
    priv = p;
    priv_changed = cycle;
    step();
  endtask

  // One fetch agent: look up, miss, wait for the fill, look up again
  task automatic agent(int a, int fetches);
    for (int n = 0; n < fetches; n++) begin
      logic [VPN_W-1:0] vpn;
      bit ok;
      int tries;

      // Pick a page that the other agent is not filling
      do begin
        vpn = pool[$urandom_range(pool.size()-1)];
        if (vpn >= 27'h400 && vpn < 27'h600) vpn = 27'h400 + ($urandom_range(511));
        if (vpn >= 27'h800 && vpn < 27'ha00) vpn = 27'h800 + ($urandom_range(511));
        if (vpn >= 27'h7f80000) vpn = {vpn[26:18], 18'($urandom_range(27'h3ffff))};
        ok = 1;
        for (int b = 0; b < AGENTS; b++)
        if (b != a && lock_valid[b] && same_leaf(locked[b], vpn)) ok = 0;
      end while (!ok);
      locked[a] = vpn;
      lock_valid[a] = 1;

      tries = 0;
      while (tries < 4) begin
        int start;
        agent_lookup[a] = '{valid: 1'b1, va_hi: vpn[VPN_W-1], vpn: vpn};
        step();
        step();
        if (result[a].hit === 1'b1) break;
        agent_lookup[a] = '0;
        agent_miss_done[a] = 0;
        agent_miss[a] = '{valid: 1'b1, vpn: vpn};
        while (!agent_miss_done[a]) step();
        agent_miss[a] = '0;
        start = resp_seen[a];
        repeat (4 * MAX_L2_LAT + 20) begin
          if (resp_seen[a] != start) break;
          step();
        end
        repeat (FILL_GRACE) step();
        tries++;
      end
      agent_lookup[a] = '0;
      lock_valid[a]   = 0;
      repeat ($urandom_range(3)) step();
    end
  endtask

  // Random lookups on the third port
  task automatic background(int cycles);
    repeat (cycles) begin
      logic [VPN_W-1:0] vpn;
      vpn = pool[$urandom_range(pool.size()-1)];
      if ($urandom_range(7) == 0) vpn = $urandom;
      agent_lookup[2] = '{
          valid: $urandom_range(7) != 0,
          va_hi: vpn[VPN_W-1] ^ ($urandom_range(15) == 0),
          vpn: vpn
      };
      step();
    end
    agent_lookup[2] = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();
  endtask

  // Bare and M-mode: PMA, PMP entries, lock
  task automatic bare_phase();
    logic [VPN_W-1:0] vpns[$];
    vpns = '{
        27'h1,
        27'h2,
        27'h0,
        27'h80000,
        27'h80123,
        27'hfffff,
        27'h100000,
        27'h7ffffff,
        27'h3000
    };
    quiet = 1;
    for (int mode = 0; mode < 4; mode++) begin
      case (mode)
        0: ;
        1: begin
          // TOR over the low RAM pages with X, NAPOT 64 KiB without X on top
          write_csr(CSR_PMPADDR0 + 0, 64'(56'h8000_8000 >> 2));
          write_csr(CSR_PMPADDR0 + 1, 64'((56'h8000_0000 >> 2) | 54'h1fff));
          write_csr(CSR_PMPADDR0 + 2, 64'(56'h1_0000_0000 >> 2));
          write_csr(CSR_PMPCFG0, 64'h00_0d_1b_0d);
        end
        2: begin
          // Lock entry 1: M-mode now sees its missing X, and rewrites are ignored
          write_csr(CSR_PMPCFG0, 64'h00_0d_9b_0d);
          write_csr(CSR_PMPCFG0, 64'h00_0d_1f_0d);
          write_csr(CSR_PMPADDR0 + 1, 64'h3f_ffff_ffff_ffff);
        end
        default: begin
          // The satp mode alone does not translate in M-mode
          write_csr(CSR_SATP, {4'd8, ASID_A, 44'h1234});
        end
      endcase
      foreach (priv_list[k]) begin
        set_priv(priv_list[k]);
        for (int rep = 0; rep < 40; rep++) begin
          foreach (vpns[i]) begin
            for (int p = 0; p < ITLB_PORTS; p++) begin
              logic [VPN_W-1:0] v;
              v = vpns[(i+p)%vpns.size()] + ((rep % 4 == 3) ? 27'(rep) : 27'd0);
              agent_lookup[p] = '{valid: (rep % 8) != 7, va_hi: (rep % 5 == 4), vpn: v};
            end
            step();
          end
        end
      end
    end
    foreach (agent_lookup[p]) agent_lookup[p] = '0;
  endtask

  // Sv39 in S and U mode with traffic from two agents
  task automatic sv39_phase(priv_e mode, logic [ASID_W-1:0] asid, int fetches);
    quiet = 0;
    write_csr(CSR_PMPADDR0, 64'h3f_ffff_ffff_ffff);
    write_csr(CSR_PMPCFG0, 64'h0d);
    write_csr(CSR_SATP, {4'd8, asid, 44'h0_0008_0000});
    set_priv(mode);
    fork
      agent(0, fetches);
      agent(1, fetches);
      background(fetches * 12);
    join
    // Drain the L2 before the next phase changes the ASID
    quiet = 1;
    while (pending.size() != 0 || accepted_unsent != 0) step();
    write_csr(CSR_SATP, {4'd8, asid ^ 16'd3, 44'h0_0008_0000});
    redirect_sfence_all();
  endtask

  task automatic redirect_sfence_all();
    sfence_all_req = 1;
    while (sfence_all_req) step();
    step();
  endtask

  task automatic send_redirect(redirect_t r);
    redirect_next = r;
    redirect_req  = 1;
    while (redirect_req) step();
    step();
  endtask

  // One request per page at the unit ports
  task automatic wait_l2_idle();
    int waited;
    waited = 0;
    while ((pending.size() != 0 || unsent.size() != 0 || l2_req_valid === 1'b1) &&
           waited < RULE_WAIT_LIMIT) begin
      step();
      waited++;
    end
    if (waited >= RULE_WAIT_LIMIT)
      fail("page rule", $sformatf("L2 did not go idle: %0d unsent misses", unsent.size()));
  endtask

  task automatic rule_miss(int a, logic [VPN_W-1:0] vpn);
    int waited;
    agent_miss_done[a] = 0;
    agent_miss[a] = '{valid: 1'b1, vpn: vpn};
    waited = 0;
    while (!agent_miss_done[a] && waited < RULE_WAIT_LIMIT) begin
      step();
      waited++;
    end
    agent_miss[a] = '0;
    if (waited >= RULE_WAIT_LIMIT) fail("page rule", $sformatf("miss for VPN %h never taken", vpn));
  endtask

  function automatic bit named(logic [VPN_W-1:0] vpn);
    foreach (pending[i]) if (pending[i].vpn == vpn) return 1;
    return 0;
  endfunction

  task automatic page_rule_phase();
    logic [VPN_W-1:0] firsts [$];
    logic [VPN_W-1:0] seconds[$];
    do_reset();
    quiet = 1;
    write_csr(CSR_PMPADDR0, 64'h3f_ffff_ffff_ffff);
    write_csr(CSR_PMPCFG0, 64'h0d);
    write_csr(CSR_SATP, {4'd8, ASID_A, 44'h0_0008_0000});
    set_priv(PRIV_S);

    // A second miss for a page whose request is out, the same VPN or another under its leaf
    firsts  = '{27'h00101, 27'h00102, 27'h00140, 27'h00400, 27'h7fc0012, 27'h00104};
    seconds = '{27'h00101, 27'h00102, 27'h00140, 27'h00400, 27'h7fc0012, 27'h00104};
    foreach (firsts[k]) begin
      int waited;
      redirect_sfence_all();
      rule_miss(0, firsts[k]);
      waited = 0;
      while (!named(
          firsts[k]
      ) && waited < RULE_WAIT_LIMIT) begin
        step();
        waited++;
      end
      if (named(firsts[k])) rule_miss(1, seconds[k]);
      else fail("page rule", $sformatf("no request for VPN %h", firsts[k]));
      wait_l2_idle();
    end

    // A miss in the cycle of the response that fills its page
    for (int round = 0; round < 40; round++) begin
      logic [VPN_W-1:0] vpn;
      logic [VPN_W-1:0] shadow;
      int waited;
      case (round % 4)
        0: begin
          vpn = 27'h00100 + 27'(round % 8);
          shadow = vpn;
        end
        1: begin
          vpn = 27'h00400 + 27'(round);
          shadow = 27'h00400 + 27'(3 * round + 1);
        end
        2: begin
          vpn = 27'h7fc0000 + 27'(round * 77);
          shadow = 27'h7fc0000 + 27'(round * 91 + 5);
        end
        default: begin
          vpn = 27'h00140;
          shadow = vpn;
        end
      endcase
      redirect_sfence_all();
      shadow_vpn   = shadow;
      shadow_armed = 1;
      rule_miss(0, vpn);
      waited = 0;
      while (shadow_armed && waited < RULE_WAIT_LIMIT) begin
        step();
        waited++;
      end
      if (shadow_armed) begin
        fail("page rule", $sformatf("miss for VPN %h never met the response", shadow));
        shadow_armed = 0;
        shadow_live  = 0;
      end
      wait_l2_idle();

      // Both pages now hit
      agent_lookup[0] = '{valid: 1'b1, va_hi: vpn[VPN_W-1], vpn: vpn};
      agent_lookup[1] = '{valid: 1'b1, va_hi: shadow[VPN_W-1], vpn: shadow};
      repeat (FILL_GRACE + 2) step();
      agent_lookup[0] = '0;
      agent_lookup[1] = '0;
    end
  endtask

  task automatic translate_from_reset(logic [ASID_W-1:0] asid);
    do_reset();
    quiet = 1;
    write_csr(CSR_PMPADDR0, 64'h3f_ffff_ffff_ffff);
    write_csr(CSR_PMPCFG0, 64'h0d);
    write_csr(CSR_SATP, {4'd8, asid, 44'h0_0008_0000});
    set_priv(PRIV_S);
  endtask

  function automatic redirect_t sfence_of_page(logic [VPN_W-1:0] vpn, logic [ASID_W-1:0] asid);
    redirect_t r;
    r = '0;
    r.valid = 1'b1;
    r.src = SRC_BE;
    r.kind = RD_SFENCE;
    r.sfence.addr_valid = 1'b1;
    r.sfence.addr = {25'd0, vpn, 12'h0};
    r.sfence.asid_valid = 1'b1;
    r.sfence.asid = asid;
    return r;
  endfunction

  // One miss with nothing else in flight: the model decides whether it must reach the L2 TLB
  task automatic bring_in(logic [VPN_W-1:0] vpn);
    bit must_request;
    bit was_evicted;
    int requests_before;
    must_request = page_taken(vpn, satp_asid) == "";
    was_evicted  = 0;
    foreach (evicted[i]) if (evicted[i] == vpn) was_evicted = 1;
    requests_before = req_count;
    rule_miss(0, vpn);
    wait_l2_idle();
    repeat (FILL_GRACE) step();
    if (must_request && req_count != requests_before + 1)
      fail("replace", $sformatf(
           "miss for VPN %h, which no entry holds, sent %0d requests",
           vpn,
           req_count - requests_before
           ));
    if (!must_request && req_count != requests_before)
      fail("replace", $sformatf(
           "miss for VPN %h, which an entry holds, sent %0d requests",
           vpn,
           req_count - requests_before
           ));
    if (must_request && was_evicted) refetches++;
    if (!must_request) held_joins++;
  endtask

  // Look up every page the model holds and the last pages it evicted, so the monitor sees each
  // required hit and each required miss
  task automatic probe_entries();
    logic [VPN_W-1:0] vpns[$];
    for (int i = 0; i < ITLB_ENTRIES; i++) if (slot_valid[i]) vpns.push_back(slots[i].vpn);
    for (int i = evicted.size() - 4; i < evicted.size(); i++)
      if (i >= 0) vpns.push_back(evicted[i]);
    for (int i = 0; i < vpns.size(); i += ITLB_PORTS) begin
      for (int p = 0; p < ITLB_PORTS; p++) begin
        if (i + p < vpns.size())
          agent_lookup[p] = '{valid: 1'b1, va_hi: vpns[i+p][VPN_W-1], vpn: vpns[i+p]};
        else agent_lookup[p] = '0;
      end
      step();
    end
    foreach (agent_lookup[p]) agent_lookup[p] = '0;
    step();
  endtask

  function automatic logic [VPN_W-1:0] oldest_evicted();
    foreach (evicted[i]) if (page_taken(evicted[i], satp_asid) == "") return evicted[i];
    return '0;
  endfunction

  // Replacement with every entry valid, and after an sfence of a few entries
  task automatic replace_phase();
    logic [VPN_W-1:0] next_page;
    int victim_before;
    int hole_before;
    int overlap_before;
    int hole_slots[3] = '{3, 17, 30};
    translate_from_reset(ASID_A);
    next_page = REPLACE_VPN;

    // Fill every entry
    repeat (ITLB_ENTRIES) begin
      bring_in(next_page);
      next_page++;
    end
    probe_entries();

    // New pages, pages the counter evicted, and pages still held
    victim_before = victim_fills;
    for (int round = 0; round < REPLACE_ROUNDS; round++) begin
      bring_in(next_page);
      next_page++;
      if (round % 3 == 2) bring_in(oldest_evicted());
      if (round % 4 == 1) bring_in(slots[(victim+5)%ITLB_ENTRIES].vpn);
      probe_entries();
    end
    if (victim_fills - victim_before < MIN_VICTIM_FILLS)
      fail("count", $sformatf(
           "%0d fills by the victim counter, %0d required",
           victim_fills - victim_before,
           MIN_VICTIM_FILLS
           ));

    // Empty three entries, refill them lowest first, then the counter again
    hole_before = hole_fills;
    foreach (hole_slots[k]) send_redirect(sfence_of_page(slots[hole_slots[k]].vpn, ASID_A));
    probe_entries();
    repeat (5) begin
      bring_in(next_page);
      next_page++;
      probe_entries();
    end
    if (hole_fills - hole_before < MIN_HOLE_FILLS)
      fail("count", $sformatf(
           "%0d fills to the lowest invalid entry below a valid one, %0d required",
           hole_fills - hole_before,
           MIN_HOLE_FILLS
           ));

    // Two requests under one 2 MiB leaf, so the second fill overlaps the first
    overlap_before = overlap_fills;
    for (int round = 0; round < 4; round++) begin
      logic [VPN_W-1:0] vpns[2];
      int waited;
      vpns = '{27'h00400 + 27'(2 * round + 1), 27'h00400 + 27'(2 * round + 2)};
      l2_hold = 1;
      foreach (vpns[k]) begin
        rule_miss(k, vpns[k]);
        waited = 0;
        while (!named(
            vpns[k]
        ) && waited < RULE_WAIT_LIMIT) begin
          step();
          waited++;
        end
        if (!named(vpns[k])) fail("replace", $sformatf("no request for VPN %h", vpns[k]));
      end
      l2_hold = 0;
      wait_l2_idle();
      repeat (FILL_GRACE) step();
      probe_entries();

      // Evict the leaf again, so each round overlaps one entry
      send_redirect(sfence_of_page(27'h00400, ASID_A));
      bring_in(next_page);
      next_page++;
      probe_entries();
    end
    $display(
        "replacement phase: %0d fills by the victim counter, %0d to a lower invalid entry, %0d over an overlapping entry",
        victim_fills - victim_before, hole_fills - hole_before, overlap_fills - overlap_before);
    if (overlap_fills - overlap_before < MIN_OVERLAP_FILLS)
      fail("count", "no fill over an overlapping entry in the replacement phase");
  endtask

  // Misaligned superpage leaves: a fault record from the cycle after the response, no entry, and
  // no cover for another miss under the leaf
  task automatic misaligned_phase();
    logic [ASID_W-1:0] asids  [2] = '{ASID_A, ASID_B};
    logic [ VPN_W-1:0] firsts [2] = '{27'h00812, 27'h7f80123};
    logic [ VPN_W-1:0] shadows[2] = '{27'h009a0, 27'h7fb0000};
    logic [ VPN_W-1:0] others [2] = '{27'h00800, 27'h7f80000};
    foreach (asids[a]) begin
      translate_from_reset(asids[a]);
      foreach (firsts[k]) begin
        logic [VPN_W-1:0] pages[3];
        redirect_t branch;
        int requests_before;
        int waited;
        pages = '{firsts[k], shadows[k], others[k]};
        redirect_sfence_all();

        // The monitor checks both ports in every cycle of the walk
        agent_lookup[1] = '{valid: 1'b1, va_hi: others[k][VPN_W-1], vpn: others[k]};
        agent_lookup[2] = '{valid: 1'b1, va_hi: firsts[k][VPN_W-1], vpn: firsts[k]};
        shadow_vpn = shadows[k];
        shadow_armed = 1;
        requests_before = req_count;
        rule_miss(0, firsts[k]);
        waited = 0;
        while (shadow_armed && waited < RULE_WAIT_LIMIT) begin
          step();
          waited++;
        end
        if (shadow_armed) begin
          fail("misaligned", $sformatf("miss for VPN %h never met the response", shadows[k]));
          shadow_armed = 0;
          shadow_live  = 0;
        end
        wait_l2_idle();
        repeat (FILL_GRACE) step();
        if (req_count != requests_before + 2)
          fail("misaligned", $sformatf(
               "misses for VPN %h and, in its response cycle, VPN %h sent %0d requests, expected 2",
               firsts[k],
               shadows[k],
               req_count - requests_before
               ));

        // A redirect clears the records, and then no page of the leaf may hit
        branch = '0;
        branch.valid = 1'b1;
        branch.src = SRC_BE;
        branch.kind = RD_BRANCH;
        send_redirect(branch);
        foreach (pages[p])
        agent_lookup[p] = '{valid: 1'b1, va_hi: pages[p][VPN_W-1], vpn: pages[p]};
        step();
        step();
        foreach (pages[p]) begin
          if (result[p].hit !== 1'b0)
            fail("misaligned", $sformatf(
                 "VPN %h under a misaligned leaf hit after the redirect", pages[p]));
          else misaligned_cleared++;
        end
        foreach (agent_lookup[p]) agent_lookup[p] = '0;

        // The page is walked again
        requests_before = req_count;
        rule_miss(0, firsts[k]);
        wait_l2_idle();
        if (req_count != requests_before + 1)
          fail("misaligned", $sformatf(
               "second miss for VPN %h sent %0d requests, expected 1",
               firsts[k],
               req_count - requests_before
               ));
        repeat (FILL_GRACE) step();
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    csr_valid = 1'b0;
    csr = '0;
    priv = PRIV_M;
    priv_changed = 0;
    l2_ready_pct = 70;
    sfence_pct = 15;
    same_cycle_pct = 25;
    quiet = 1;
    sfence_all_req = 0;
    redirect_req = 0;
    l2_hold = 0;
    foreach (agent_lookup[p]) agent_lookup[p] = '0;
    shadow_armed = 0;
    shadow_live = 0;
    rule_requests = 0;
    rule_joins = 0;
    rule_same_cycle = 0;
    rule_errors = 0;
    foreach (agent_miss[a]) begin
      agent_miss[a] = '0;
      lock_valid[a] = 0;
      resp_seen[a]  = 0;
    end
    build_page_table();
    do_reset();

    // Lookup with valid low and translation off after reset
    bare_phase();

    // Sv39 phases, each from reset so no PMP lock survives
    do_reset();
    sv39_phase(PRIV_S, ASID_A, AGENT_FETCHES);
    sv39_phase(PRIV_U, ASID_B, AGENT_FETCHES);
    sv39_phase(PRIV_S, ASID_B, AGENT_FETCHES);
    sv39_phase(PRIV_U, ASID_A, AGENT_FETCHES);

    // Sv39 without a PMP entry: every translated page faults in S-mode
    do_reset();
    write_csr(CSR_SATP, {4'd8, ASID_A, 44'h0_0008_0000});
    set_priv(PRIV_S);
    quiet = 0;
    fork
      agent(0, 40);
      agent(1, 40);
    join
    quiet = 1;
    while (pending.size() != 0 || accepted_unsent != 0) step();
    repeat (5) step();

    page_rule_phase();
    replace_phase();
    misaligned_phase();

    foreach (hit_by_kind[key]) $display("hits %6d  %s", hit_by_kind[key], key);
    foreach (err_by_key[key]) $display("mismatches %6d  %s", err_by_key[key], key);
    $display("hits that were required %0d", must_hits);
    $display(
        "checks %0d, hits %0d, fills %0d, sfences %0d, same-cycle drops %0d, page faults %0d, access faults %0d, requests %0d, miss events %0d",
        checks, hits, fills, sfences, same_cycle_drops, page_faults, access_faults, req_count,
        ev_count);
    $display(
        "page rule: %0d requests judged, %0d misses joined a request or entry, %0d of them in the cycle of the filling response, %0d broke it",
        rule_requests, rule_joins, rule_same_cycle, rule_errors);
    $display(
        "replacement: %0d fills by the victim counter, %0d to a lower invalid entry, %0d over an overlapping entry, %0d evicted pages walked again, %0d held pages joined",
        victim_fills, hole_fills, overlap_fills, refetches, held_joins);
    $display(
        "misaligned leaves: %0d of 2 MiB and %0d of 1 GiB, %0d and %0d record hits in the cycle after, %0d misses under them walked, %0d lookups missed after the redirect",
        misaligned_responses[1], misaligned_responses[2], misaligned_first_hits[1],
        misaligned_first_hits[2], misaligned_uncovered, misaligned_cleared);
    if (refetches < MIN_REFETCHES) fail("count", "too few evicted pages walked again");
    if (held_joins < MIN_HELD_JOINS) fail("count", "too few misses to held pages");
    for (int level = 1; level <= 2; level++) begin
      if (misaligned_responses[level] < MIN_MISALIGNED_EACH)
        fail("count", $sformatf("too few misaligned level %0d leaves", level));
      if (misaligned_first_hits[level] < MIN_MISALIGNED_EACH)
        fail("count", $sformatf(
             "too few misaligned level %0d records seen in the cycle after the response", level));
    end
    if (misaligned_uncovered < MIN_MISALIGNED_WALKED)
      fail("count", "too few misses under a misaligned leaf");
    if (misaligned_cleared < MIN_MISALIGNED_CLEARED)
      fail("count", "too few lookups after a misaligned leaf");
    if (rule_joins < MIN_RULE_JOINS) fail("count", "too few misses joined a request or entry");
    if (rule_same_cycle < MIN_RULE_SAME_CYCLE)
      fail("count", "too few misses in the cycle of the filling response");
    if (ev_count != req_count)
      fail("events", $sformatf("%0d miss events for %0d L2 requests", ev_count, req_count));
    if (checks < MIN_CHECKS) fail("count", "too few lookups checked");
    if (hits < MIN_HITS) fail("count", "too few hits");
    if (fills < MIN_FILLS) fail("count", "too few fills");
    if (sfences < MIN_SFENCE) fail("count", "too few sfences");
    if (same_cycle_drops < MIN_SAME_CYCLE_DROPS) fail("count", "too few same-cycle sfence drops");
    if (page_faults < MIN_PAGE_FAULTS) fail("count", "too few page faults");
    if (access_faults < MIN_ACCESS_FAULTS) fail("count", "too few access faults");
    if (errors != 0) $error("tb_lk_itlb: %0d errors", errors);
    else $display("tb_lk_itlb: passed");
    $finish;
  end

endmodule
