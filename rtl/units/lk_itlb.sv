// Fully associative ITLB with L2 TLB misses, PMP and PMA checks
//
// Thirty-two entries in flops answer three lookup ports in the cycle they are asked. A fetch
// miss becomes an L2 TLB request with ID 0 or 1. A leaf response is installed one cycle after it
// arrives, and a fault response leaves a fault record for its VPN at once. With translation off the PC is the physical address, and in both
// modes the physical page goes through the PMA table and the PMP entries.
module lk_itlb
  import lk_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_csr_valid,
    input  csr_write_t                   i_csr,
    input  priv_e                        i_priv,
    input  redirect_t                    i_redirect,
    output logic                         o_satp_sv39,
    output logic                         o_sv39,
    input  tlb_lookup_t [ITLB_PORTS-1:0] i_lookup,
    output tlb_result_t [ITLB_PORTS-1:0] o_result,
    input  tlb_miss_t                    i_miss,
    output logic                         o_miss_ready,
    output logic                         o_l2_req_valid,
    input  logic                         i_l2_req_ready,
    output l2tlb_req_t                   o_l2_req,
    input  logic                         i_l2_resp_valid,
    input  l2tlb_resp_t                  i_l2_resp,
    output logic                         o_ev_miss
);

  // Reset register
  logic rst_n_r;
  logic open_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // The handshakes are closed by open_r, which is low in exactly the cycles in
  // which rst_n_r is low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else open_r <= 1'b1;
  end

  localparam int ENTRY_W = $clog2(ITLB_ENTRIES);
  localparam int MISSES = 2;
  localparam int LEVEL_W = 2;
  localparam int VPN_PART_W = 9;
  localparam logic [3:0] SATP_MODE_SV39 = 4'd8;
  localparam int SATP_MODE_LSB = 60;
  localparam int SATP_ASID_LSB = 44;

  typedef struct packed {
    logic               valid;
    logic [LEVEL_W-1:0] level;
    logic [VPN_W-1:0]   vpn;
    logic [ASID_W-1:0]  asid;
    logic               g;
    logic [PPN_W-1:0]   ppn;
    logic               u;
    logic               x;
  } entry_t;

  typedef struct packed {
    logic              busy;
    logic              drop;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
  } miss_slot_t;

  typedef struct packed {
    logic              valid;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
  } fault_rec_t;

  // VPN compare at a page level: 0 compares all, 1 VPN[2:1], 2 VPN[2]
  function automatic logic vpn_match(logic [LEVEL_W-1:0] level, logic [VPN_W-1:0] a,
                                     logic [VPN_W-1:0] b);
    logic hi;
    logic mid;
    logic lo;
    hi  = a[VPN_W-1:2*VPN_PART_W] == b[VPN_W-1:2*VPN_PART_W];
    mid = a[2*VPN_PART_W-1:VPN_PART_W] == b[2*VPN_PART_W-1:VPN_PART_W];
    lo  = a[VPN_PART_W-1:0] == b[VPN_PART_W-1:0];
    return hi && (level >= 2'd2 || mid) && (level != 2'd0 || lo);
  endfunction

  // Physical page of a hit, low VPN bits filling a superpage
  function automatic logic [PPN_W-1:0] leaf_page(logic [LEVEL_W-1:0] level, logic [PPN_W-1:0] ppn,
                                                 logic [2*VPN_PART_W-1:0] vpn);
    logic [PPN_W-1:0] page;
    page = ppn;
    if (level != 2'd0) page[VPN_PART_W-1:0] = vpn[VPN_PART_W-1:0];
    if (level >= 2'd2) page[2*VPN_PART_W-1:VPN_PART_W] = vpn[2*VPN_PART_W-1:VPN_PART_W];
    return page;
  endfunction

  function automatic logic pma_ok(logic [PPN_W-1:0] page);
    logic ok;
    ok = 1'b0;
    for (int r = 0; r < PMA_REGIONS; r++) begin
      logic [PADDR_W-1:0] address;
      address = {page, PAGE_OFF_W'(0)};
      if (address >= PMA_BASE[r] && address < PMA_BASE[r] + PMA_SIZE[r]) begin
        ok = 1'b1;
      end
    end
    return ok;
  endfunction

  // satp
  logic [       3:0] satp_mode_r;
  logic [ASID_W-1:0] asid_r;
  logic              satp_sv39;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      satp_mode_r <= '0;
      asid_r      <= '0;
    end else if (i_csr_valid && i_csr.addr == CSR_SATP) begin
      satp_mode_r <= i_csr.data[SATP_MODE_LSB+:4];
      asid_r      <= i_csr.data[SATP_ASID_LSB+:ASID_W];
    end
  end

  assign satp_sv39   = (satp_mode_r == SATP_MODE_SV39);
  assign o_satp_sv39 = satp_sv39;
  assign o_sv39      = satp_sv39 && (i_priv != PRIV_M);

  // State
  entry_t     [ITLB_ENTRIES-1:0] entry_r;
  miss_slot_t [      MISSES-1:0] slot_r;
  fault_rec_t [      MISSES-1:0] fault_r;
  logic       [     ENTRY_W-1:0] victim_r;
  logic                          req_valid_r;
  l2tlb_req_t                    req_r;

  logic                          sfence;
  assign sfence = i_redirect.valid && i_redirect.src == SRC_BE && i_redirect.kind == RD_SFENCE;

  // The read bit of a leaf and most redirect fields are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{i_l2_resp.r, i_redirect};

  // Lookup ports
  logic   [ITLB_PORTS-1:0][ITLB_ENTRIES-1:0] port_match;
  logic   [ITLB_PORTS-1:0][       PPN_W-1:0] bare_page;
  logic   [ITLB_PORTS-1:0][       PPN_W-1:0] phys_page;
  logic   [ITLB_PORTS-1:0]                   pmp_ok;

  entry_t [ITLB_PORTS-1:0]                   selected;
  logic   [ITLB_PORTS-1:0]                   entry_hit;
  logic   [ITLB_PORTS-1:0]                   fault_hit;
  logic   [ITLB_PORTS-1:0]                   perm_fail;

  always_comb begin
    for (int k = 0; k < ITLB_PORTS; k++) begin
      for (int e = 0; e < ITLB_ENTRIES; e++) begin
        port_match[k][e] = entry_r[e].valid &&
            vpn_match(entry_r[e].level, entry_r[e].vpn, i_lookup[k].vpn) &&
            (entry_r[e].g || entry_r[e].asid == asid_r);
      end

      // One-hot AND-OR select
      selected[k] = '0;
      for (int e = 0; e < ITLB_ENTRIES; e++) begin
        selected[k] = selected[k] | ({$bits(entry_t) {port_match[k][e]}} & entry_r[e]);
      end
      entry_hit[k] = |port_match[k];

      fault_hit[k] = 1'b0;
      for (int m = 0; m < MISSES; m++) begin
        fault_hit[k] = fault_hit[k] || (fault_r[m].valid && fault_r[m].vpn == i_lookup[k].vpn &&
                                        fault_r[m].asid == asid_r);
      end

      perm_fail[k] = !selected[k].x || (i_priv == PRIV_S && selected[k].u) ||
                     (i_priv == PRIV_U && !selected[k].u);

      bare_page[k] = PPN_W'({i_lookup[k].va_hi, i_lookup[k].vpn});
      phys_page[k] = o_sv39 ? leaf_page(selected[k].level, selected[k].ppn,
                                        i_lookup[k].vpn[2*VPN_PART_W-1:0]) : bare_page[k];
    end
  end

  // Results: page faults ahead of access faults
  always_comb begin
    for (int k = 0; k < ITLB_PORTS; k++) begin
      o_result[k] = '0;
      if (!o_sv39) begin
        o_result[k].hit = i_lookup[k].valid;
        o_result[k].ppn = bare_page[k];
        if (i_lookup[k].va_hi || !pma_ok(bare_page[k]) || !pmp_ok[k]) begin
          o_result[k].fault = FAULT_ACCESS;
        end
      end else if (i_lookup[k].va_hi != i_lookup[k].vpn[VPN_W-1]) begin
        o_result[k].hit   = i_lookup[k].valid;
        o_result[k].fault = FAULT_PAGE;
      end else if (entry_hit[k]) begin
        o_result[k].hit = i_lookup[k].valid;
        o_result[k].ppn = phys_page[k];
        if (perm_fail[k]) begin
          o_result[k].fault = FAULT_PAGE;
        end else if (!pma_ok(phys_page[k]) || !pmp_ok[k]) begin
          o_result[k].fault = FAULT_ACCESS;
        end
      end else if (fault_hit[k]) begin
        o_result[k].hit   = i_lookup[k].valid;
        o_result[k].fault = FAULT_PAGE;
      end
    end
  end

  lk_itlb_pmp u_pmp (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_r),
      .i_csr_valid(i_csr_valid),
      .i_csr      (i_csr),
      .i_priv     (i_priv),
      .i_page     (phys_page),
      .o_ok       (pmp_ok)
  );

  // Response: fill, fault record or drop
  miss_slot_t resp_slot;
  logic       resp_live;
  logic       resp_misaligned;
  logic       fill;
  logic       fault_set;

  assign resp_slot = slot_r[i_l2_resp.id];
  assign resp_misaligned = (i_l2_resp.level == 2'd1 && i_l2_resp.ppn[VPN_PART_W-1:0] != '0) ||
                           (i_l2_resp.level >= 2'd2 && i_l2_resp.ppn[2*VPN_PART_W-1:0] != '0);
  assign resp_live = i_l2_resp_valid && resp_slot.busy && !resp_slot.drop && !sfence;
  assign fill = resp_live && !i_l2_resp.fault && !resp_misaligned;
  assign fault_set = resp_live && (i_l2_resp.fault || resp_misaligned);

  entry_t fill_entry;

  assign fill_entry = '{
          valid: 1'b1,
          level: i_l2_resp.level,
          vpn: resp_slot.vpn,
          asid: resp_slot.asid,
          g: i_l2_resp.g,
          ppn: i_l2_resp.ppn,
          u: i_l2_resp.u,
          x: i_l2_resp.x
      };

  // Install register. The leaf is written one cycle after its response, so the overlap search
  // and the entry write enables start from a register and not from the L2 TLB port. An
  // sfence.vma in the install cycle removes the leaf if its operands name it, as it would an
  // entry.
  logic   install_r;
  entry_t install_entry_r;
  logic   install_killed;
  logic   install;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      install_r <= 1'b0;
    end else begin
      install_r <= fill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill) begin
      install_entry_r <= fill_entry;
    end
  end

  // Miss intake. The F1 lookup that found the miss may have read the entries before a fill
  // landed, so the page is checked again against the entries, this cycle's response and the
  // leaf being installed. A covered or outstanding page is taken without a request and the
  // lookup repeats.
  logic [      MISSES-1:0] slot_same;
  logic [ITLB_ENTRIES-1:0] miss_entry_match;
  logic                    miss_fill_match;
  logic                    miss_known;
  logic                    miss_new;
  logic                    slot_free;
  logic [  L2TLB_ID_W-1:0] free_id;

  always_comb begin
    for (int m = 0; m < MISSES; m++) begin
      slot_same[m] = slot_r[m].busy && !slot_r[m].drop && slot_r[m].vpn == i_miss.vpn &&
                     slot_r[m].asid == asid_r;
    end
    for (int e = 0; e < ITLB_ENTRIES; e++) begin
      miss_entry_match[e] = entry_r[e].valid &&
          vpn_match(entry_r[e].level, entry_r[e].vpn, i_miss.vpn) &&
          (entry_r[e].g || entry_r[e].asid == asid_r);
    end
    miss_fill_match = (fill && vpn_match(fill_entry.level, fill_entry.vpn, i_miss.vpn) &&
                       (fill_entry.g || fill_entry.asid == asid_r)) ||
        (install_r && vpn_match(install_entry_r.level, install_entry_r.vpn, i_miss.vpn) &&
         (install_entry_r.g || install_entry_r.asid == asid_r));
    miss_known = |slot_same || |miss_entry_match || miss_fill_match;
    slot_free = !slot_r[0].busy || !slot_r[1].busy;
    free_id = slot_r[0].busy ? 1'b1 : 1'b0;
  end

  assign o_miss_ready = open_r && !sfence &&
                        (miss_known || (slot_free && (!req_valid_r || i_l2_req_ready)));
  assign miss_new = i_miss.valid && o_miss_ready && !miss_known;

  // Request register
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      req_valid_r <= 1'b0;
      req_r       <= '0;
    end else if (miss_new) begin
      req_valid_r <= 1'b1;
      req_r.id    <= free_id;
      req_r.vpn   <= i_miss.vpn;
      req_r.asid  <= asid_r;
    end else if (i_l2_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  assign o_l2_req_valid = req_valid_r && open_r;
  assign o_l2_req       = req_r;
  assign o_ev_miss      = o_l2_req_valid && i_l2_req_ready;

  // Fill placement: over an overlapping entry, else first invalid, else round robin. The
  // choice stays one-hot, and the lowest set bit is taken as x & -x, so the search is a carry
  // chain rather than a 32-deep priority.
  logic [ITLB_ENTRIES-1:0] overlap;
  logic [ITLB_ENTRIES-1:0] invalid;
  logic [ITLB_ENTRIES-1:0] fill_select;
  logic [ITLB_ENTRIES-1:0] fill_kill;
  logic                    use_victim;

  always_comb begin
    for (int e = 0; e < ITLB_ENTRIES; e++) begin
      logic [LEVEL_W-1:0] coarse;
      coarse = (entry_r[e].level > install_entry_r.level) ? entry_r[e].level :
          install_entry_r.level;
      overlap[e] = entry_r[e].valid && vpn_match(coarse, entry_r[e].vpn, install_entry_r.vpn) &&
          (entry_r[e].g || install_entry_r.g || entry_r[e].asid == install_entry_r.asid);
      invalid[e] = !entry_r[e].valid;
    end

    use_victim = 1'b0;
    if (|overlap) begin
      fill_select = overlap & (~overlap + 1'b1);
    end else if (|invalid) begin
      fill_select = invalid & (~invalid + 1'b1);
    end else begin
      fill_select = ITLB_ENTRIES'(1) << victim_r;
      use_victim  = 1'b1;
    end

    // Other overlapping entries go, so a lookup never hits twice
    fill_kill = {ITLB_ENTRIES{install}} & overlap & ~fill_select;
  end

  // sfence.vma operands
  logic [ITLB_ENTRIES-1:0] sfence_kill;
  logic [       VPN_W-1:0] sfence_vpn;

  assign sfence_vpn = i_redirect.sfence.addr[PAGE_OFF_W+:VPN_W];

  always_comb begin
    for (int e = 0; e < ITLB_ENTRIES; e++) begin
      logic by_addr;
      logic by_asid;
      by_addr = vpn_match(entry_r[e].level, entry_r[e].vpn, sfence_vpn);
      by_asid = !entry_r[e].g && entry_r[e].asid == i_redirect.sfence.asid;
      sfence_kill[e] = sfence && (!i_redirect.sfence.addr_valid || by_addr) &&
                       (!i_redirect.sfence.asid_valid || by_asid);
    end
  end

  assign install_killed = sfence && (!i_redirect.sfence.addr_valid || vpn_match(
      install_entry_r.level, install_entry_r.vpn, sfence_vpn
  )) && (!i_redirect.sfence.asid_valid ||
         (!install_entry_r.g && install_entry_r.asid == i_redirect.sfence.asid));
  assign install = install_r && !install_killed;

  // Entries
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      entry_r  <= '0;
      victim_r <= '0;
    end else begin
      for (int e = 0; e < ITLB_ENTRIES; e++) begin
        if (sfence_kill[e] || fill_kill[e]) begin
          entry_r[e].valid <= 1'b0;
        end
      end
      for (int e = 0; e < ITLB_ENTRIES; e++) begin
        if (install && fill_select[e]) begin
          entry_r[e] <= install_entry_r;
        end
      end
      if (install && use_victim) begin
        victim_r <= victim_r + 1'b1;
      end
    end
  end

  // Outstanding misses
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      slot_r <= '0;
    end else begin
      for (int m = 0; m < MISSES; m++) begin
        if (sfence) begin
          slot_r[m].drop <= 1'b1;
        end
        if (i_l2_resp_valid && i_l2_resp.id == L2TLB_ID_W'(m)) begin
          slot_r[m].busy <= 1'b0;
        end
      end
      if (miss_new) begin
        slot_r[free_id].busy <= 1'b1;
        slot_r[free_id].drop <= 1'b0;
        slot_r[free_id].vpn  <= i_miss.vpn;
        slot_r[free_id].asid <= asid_r;
      end
    end
  end

  // Fault records, one per ID, cleared by any redirect or a fill of the same page
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      fault_r <= '0;
    end else begin
      for (int m = 0; m < MISSES; m++) begin
        if (i_redirect.valid ||
            (fill && fault_r[m].vpn == resp_slot.vpn && fault_r[m].asid == resp_slot.asid)) begin
          fault_r[m].valid <= 1'b0;
        end
      end
      if (fault_set) begin
        fault_r[i_l2_resp.id].valid <= 1'b1;
        fault_r[i_l2_resp.id].vpn   <= resp_slot.vpn;
        fault_r[i_l2_resp.id].asid  <= resp_slot.asid;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  // L2 TLB request handshake
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_l2_req_valid && !i_l2_req_ready |=> o_l2_req_valid && $stable(
      o_l2_req
  ))
  else $error("L2 TLB request changed before it was taken");

  assert property (@(posedge i_clk) disable iff (checks_off) req_valid_r |-> slot_r[req_r.id].busy)
  else $error("L2 TLB request without an outstanding slot");

  // One request per page. A request in its first cycle names no page that a live request
  // names or that a valid entry covers. The entries then hold every fill up to the cycle the
  // miss was taken, which is the last response the request could have seen.
  logic                    req_wait_r;
  logic                    req_first;
  logic [ITLB_ENTRIES-1:0] req_entry_match;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      req_wait_r <= 1'b0;
    end else begin
      req_wait_r <= o_l2_req_valid && !i_l2_req_ready;
    end
  end

  assign req_first = o_l2_req_valid && !req_wait_r;

  always_comb begin
    for (int e = 0; e < ITLB_ENTRIES; e++) begin
      logic page_hit;
      page_hit = vpn_match(entry_r[e].level, entry_r[e].vpn, req_r.vpn);
      req_entry_match[e] = entry_r[e].valid && page_hit &&
          (entry_r[e].g || entry_r[e].asid == req_r.asid);
    end
  end

  a_req_page_covered :
  assert property (@(posedge i_clk) disable iff (checks_off) req_first |-> !(|req_entry_match))
  else
    $error("L2 TLB request for VPN %h ASID %h, which an ITLB entry covers", req_r.vpn, req_r.asid);

  miss_slot_t other_slot;
  assign other_slot = slot_r[req_r.id^1'b1];

  a_req_page_outstanding :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   req_first |-> !(other_slot.busy && !other_slot.drop &&
                                   other_slot.vpn == req_r.vpn && other_slot.asid == req_r.asid))
  else
    $error("L2 TLB request for VPN %h ASID %h, which a live request names", req_r.vpn, req_r.asid);

  a_live_pages_differ :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   !(slot_r[0].busy && !slot_r[0].drop && slot_r[1].busy && !slot_r[1].drop &&
                     slot_r[0].vpn == slot_r[1].vpn && slot_r[0].asid == slot_r[1].asid))
  else $error("two outstanding L2 TLB requests for one page");

  // Responses only for sent requests
  assert property (@(posedge i_clk) disable iff (checks_off)
                   i_l2_resp_valid |-> resp_slot.busy && !(req_valid_r && req_r.id == i_l2_resp.id))
  else $error("L2 TLB response with ID %0d not outstanding", i_l2_resp.id);

  assert property (@(posedge i_clk) disable iff (checks_off) miss_new |-> !slot_r[free_id].busy)
  else $error("miss allocated a busy ID");

  // One entry per lookup
  for (genvar k = 0; k < ITLB_PORTS; k++) begin : g_hit_check
    assert property (@(posedge i_clk) disable iff (checks_off) i_lookup[k].valid |-> $onehot0(
        port_match[k]
    ))
    else $error("ITLB port %0d hit more than one entry", k);
  end

  assert property (@(posedge i_clk) disable iff (checks_off) fill |-> !sfence)
  else $error("fill in an sfence cycle");

  assert property (@(posedge i_clk) disable iff (checks_off) install |-> $onehot(fill_select))
  else $error("install writes %0d entries", $countones(fill_select));
`endif

endmodule
