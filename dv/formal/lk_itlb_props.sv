// L2 TLB request properties of the ITLB, checked against a shadow of each request ID
module lk_itlb_props
  import lk_pkg::*;
(
    input logic                                                       i_clk,
    input logic                                                       i_rst_n,
    input logic                                                       i_csr_valid,
    input csr_write_t                                                 i_csr,
    input redirect_t                                                  i_redirect,
    input tlb_miss_t                                                  i_miss,
    input logic                                                       o_miss_ready,
    input logic                                                       o_l2_req_valid,
    input logic                                                       i_l2_req_ready,
    input l2tlb_req_t                                                 o_l2_req,
    input logic                                                       i_l2_resp_valid,
    input l2tlb_resp_t                                                i_l2_resp,
    input logic                                                       fill,
    input logic                                                       fault_set,
    input logic        [       VPN_W-1:0]                             fill_vpn,
    input logic        [      ASID_W-1:0]                             fill_asid,
    input logic        [             1:0][        2+VPN_W+ASID_W-1:0] slot_r,
    input logic        [      ASID_W-1:0]                             satp_asid,
    input logic        [             1:0]                             fill_level,
    input logic                                                       fill_g,
    input logic                                                       install,
    input logic        [       VPN_W-1:0]                             install_vpn,
    input logic        [      ASID_W-1:0]                             install_asid,
    input logic        [             1:0]                             install_level,
    input logic                                                       install_g,
    input logic        [ITLB_ENTRIES-1:0][4+VPN_W+ASID_W+PPN_W+2-1:0] entry_r,
    input logic                                                       unit_covered
);

  // Entry layout of the unit: valid, level, vpn, asid, g, ppn, u, x
  localparam int ENTRY_LOW = PPN_W + 2;
  logic [ITLB_ENTRIES-1:0]             entry_valid;
  logic [ITLB_ENTRIES-1:0][       1:0] entry_level;
  logic [ITLB_ENTRIES-1:0][ VPN_W-1:0] entry_vpn;
  logic [ITLB_ENTRIES-1:0][ASID_W-1:0] entry_asid;
  logic [ITLB_ENTRIES-1:0]             entry_g;

  for (genvar e = 0; e < ITLB_ENTRIES; e++) begin : g_entry
    assign entry_g[e]     = entry_r[e][ENTRY_LOW];
    assign entry_asid[e]  = entry_r[e][ENTRY_LOW+1+:ASID_W];
    assign entry_vpn[e]   = entry_r[e][ENTRY_LOW+1+ASID_W+:VPN_W];
    assign entry_level[e] = entry_r[e][ENTRY_LOW+1+ASID_W+VPN_W+:2];
    assign entry_valid[e] = entry_r[e][ENTRY_LOW+3+ASID_W+VPN_W];
  end

  localparam int IDS = 2;
  localparam int SATP_ASID_LSB = 44;

  // Shadow of each request ID
  logic       [   IDS-1:0]             busy_r;
  logic       [   IDS-1:0]             sent_r;
  logic       [   IDS-1:0]             stale_r;
  logic       [   IDS-1:0][ VPN_W-1:0] vpn_r;
  logic       [   IDS-1:0][ASID_W-1:0] asid_r;
  logic                                hold_r;
  l2tlb_req_t                          req_last_r;
  logic       [ASID_W-1:0]             cur_asid_r;
  logic                                expect_r;
  logic                                expect_none_r;
  logic       [ VPN_W-1:0]             expect_vpn_r;
  logic       [ASID_W-1:0]             expect_asid_r;

  logic                                sfence;
  logic                                new_req;
  logic                                req_fire;
  logic                                miss_take;
  logic                                miss_dup;
  logic       [   IDS-1:0]             slot_busy;
  logic       [   IDS-1:0]             slot_drop;
  logic       [   IDS-1:0][ VPN_W-1:0] slot_vpn;
  logic       [   IDS-1:0][ASID_W-1:0] slot_asid;
  logic       [   IDS-1:0]             view_busy;
  logic       [   IDS-1:0]             view_stale;
  logic       [   IDS-1:0][ VPN_W-1:0] view_vpn;
  logic       [   IDS-1:0][ASID_W-1:0] view_asid;

  assign sfence = i_redirect.valid && (i_redirect.src == SRC_BE) && (i_redirect.kind == RD_SFENCE);
  assign new_req = o_l2_req_valid && !hold_r;
  assign req_fire = o_l2_req_valid && i_l2_req_ready;
  assign miss_take = i_miss.valid && o_miss_ready;

  // A request counts from the cycle it appears on the port
  always_comb begin
    for (int m = 0; m < IDS; m++) begin
      if (new_req && (o_l2_req.id == L2TLB_ID_W'(m))) begin
        view_busy[m]  = 1'b1;
        view_stale[m] = 1'b0;
        view_vpn[m]   = o_l2_req.vpn;
        view_asid[m]  = o_l2_req.asid;
      end else begin
        view_busy[m]  = busy_r[m];
        view_stale[m] = stale_r[m];
        view_vpn[m]   = vpn_r[m];
        view_asid[m]  = asid_r[m];
      end
    end
  end

  // Sv39 page match: a 4 KiB leaf compares VPN[2:0], 2 MiB VPN[2:1], 1 GiB VPN[2]
  function automatic logic page_covers(logic [1:0] level, logic [VPN_W-1:0] page,
                                       logic [VPN_W-1:0] vpn);
    logic same2;
    logic same1;
    logic same0;
    same2 = page[26:18] == vpn[26:18];
    same1 = page[17:9] == vpn[17:9];
    same0 = page[8:0] == vpn[8:0];
    return same2 && (level[1] || same1) && (level != 2'd0 || same0);
  endfunction

  // A miss needs no request when a live request, a valid entry, this cycle's fill or the leaf
  // being installed covers it.
  // The request proof cuts the unit's own coverage match free (itlb.sby), which keeps the entry
  // array out of its cone, and so holds whatever the match says. The match task proves the
  // unit's match equal to ours on every miss.
  logic covered;

  always_comb begin
    covered = (fill && page_covers(fill_level, fill_vpn, i_miss.vpn) &&
               (fill_g || (fill_asid == cur_asid_r))) ||
        (install && page_covers(install_level, install_vpn, i_miss.vpn) &&
         (install_g || (install_asid == cur_asid_r)));
    for (int e = 0; e < ITLB_ENTRIES; e++) begin
      if (entry_valid[e] && page_covers(
              entry_level[e], entry_vpn[e], i_miss.vpn
          ) && (entry_g[e] || (entry_asid[e] == cur_asid_r))) begin
        covered = 1'b1;
      end
    end
`ifdef FORMAL
    miss_dup = unit_covered;
`else
    miss_dup = covered;
`endif
    for (int m = 0; m < IDS; m++) begin
      if (view_busy[m] && !view_stale[m] && (view_vpn[m] == i_miss.vpn) &&
          (view_asid[m] == cur_asid_r)) begin
        miss_dup = 1'b1;
      end
    end
  end

  for (genvar m = 0; m < IDS; m++) begin : g_slot
    assign slot_busy[m] = slot_r[m][1+VPN_W+ASID_W];
    assign slot_drop[m] = slot_r[m][VPN_W+ASID_W];
    assign slot_vpn[m]  = slot_r[m][ASID_W+:VPN_W];
    assign slot_asid[m] = slot_r[m][ASID_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= '0;
      sent_r        <= '0;
      stale_r       <= '0;
      hold_r        <= 1'b0;
      cur_asid_r    <= '0;
      expect_r      <= 1'b0;
      expect_none_r <= 1'b0;
    end else begin
      for (int m = 0; m < IDS; m++) begin
        if (new_req && (o_l2_req.id == L2TLB_ID_W'(m))) begin
          busy_r[m]  <= 1'b1;
          sent_r[m]  <= 1'b0;
          stale_r[m] <= sfence;
          vpn_r[m]   <= o_l2_req.vpn;
          asid_r[m]  <= o_l2_req.asid;
        end else begin
          if (i_l2_resp_valid && (i_l2_resp.id == L2TLB_ID_W'(m))) busy_r[m] <= 1'b0;
          if (sfence && busy_r[m]) stale_r[m] <= 1'b1;
        end
        if (req_fire && (o_l2_req.id == L2TLB_ID_W'(m))) sent_r[m] <= 1'b1;
      end
      hold_r <= o_l2_req_valid && !i_l2_req_ready;
      req_last_r <= o_l2_req;
      if (i_csr_valid && (i_csr.addr == CSR_SATP)) begin
        cur_asid_r <= i_csr.data[SATP_ASID_LSB+:ASID_W];
      end
      expect_r      <= miss_take && !miss_dup;
      expect_none_r <= miss_take && miss_dup;
      expect_vpn_r  <= i_miss.vpn;
      expect_asid_r <= cur_asid_r;
    end
  end

  // Properties
  logic           p_id_free;
  logic           p_two_out;
  logic           p_page_once;
  logic           p_miss_request;
  logic           p_dup_quiet;
  logic           p_stale_drop;
  logic           p_live_use;
  logic           p_fill_page;
  logic [IDS-1:0] p_link_slot;
  logic           p_link_asid;
  logic           p_link_req;
  logic           p_req_stable;

  assign p_id_free = !new_req || !busy_r[o_l2_req.id];
  assign p_two_out = (32'(view_busy[0]) + 32'(view_busy[1])) <= IDS;
  assign p_page_once = !(view_busy[0] && view_busy[1] && !view_stale[0] && !view_stale[1] &&
                         (view_vpn[0] == view_vpn[1]) && (view_asid[0] == view_asid[1]));
  // A reset may drop a waiting request, and a one-cycle reset can end in the cycle checked
  assign p_miss_request = !expect_r || !i_rst_n ||
      (new_req && (o_l2_req.vpn == expect_vpn_r) && (o_l2_req.asid == expect_asid_r));
  assign p_dup_quiet = !expect_none_r || !new_req;
  assign p_stale_drop = !i_l2_resp_valid || !(stale_r[i_l2_resp.id] || sfence) ||
      (!fill && !fault_set);
  assign p_live_use = !i_l2_resp_valid || stale_r[i_l2_resp.id] || sfence || fill || fault_set;
  assign p_fill_page = !fill ||
      ((fill_vpn == vpn_r[i_l2_resp.id]) && (fill_asid == asid_r[i_l2_resp.id]));

  assign p_link_asid = satp_asid == cur_asid_r;
  assign p_link_req = !o_l2_req_valid || new_req || (busy_r[o_l2_req.id] && !sent_r[o_l2_req.id]);
  assign p_req_stable = !hold_r || !i_rst_n || (o_l2_req_valid && (o_l2_req == req_last_r));

  for (genvar m = 0; m < IDS; m++) begin : g_link
    assign p_link_slot[m] = (slot_busy[m] == view_busy[m]) &&
        (!view_busy[m] || ((slot_drop[m] == view_stale[m]) && (slot_vpn[m] == view_vpn[m]) &&
                           (slot_asid[m] == view_asid[m]))) &&
        (!busy_r[m] || sent_r[m] || !i_rst_n ||
         (o_l2_req_valid && (o_l2_req.id == L2TLB_ID_W'(m)))) &&
        (!hold_r || !sent_r[o_l2_req.id]);
  end

  // L2 TLB: a response only for a request it took, in a later cycle
  logic e_resp_sent;
  assign e_resp_sent = !i_l2_resp_valid || (busy_r[i_l2_resp.id] && sent_r[i_l2_resp.id]);

  // Fields no property looks at
  logic unused;
  assign unused = ^{i_redirect, i_l2_resp};

`ifdef FORMAL
  // Proof: the neighbour rules are assumptions, and the first cycle is in reset
  logic init_r = 1'b1;
  always @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) assume (e_resp_sent);
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_id_free : assert (p_id_free);
      a_two_out : assert (p_two_out);
      a_page_once : assert (p_page_once);
      a_miss_request : assert (p_miss_request);
      a_dup_quiet : assert (p_dup_quiet);
      a_stale_drop : assert (p_stale_drop);
      a_live_use : assert (p_live_use);
      a_fill_page : assert (p_fill_page);
      a_link_slot : assert (&p_link_slot);
      a_link_asid : assert (p_link_asid);
      a_link_req : assert (p_link_req);
      a_req_stable : assert (p_req_stable);
      a_covered_match : assert (!i_miss.valid || (unit_covered == covered));
    end
  end
`else
  // Simulation: every rule and property is a concurrent assertion
  // The reset input is a register that changes at the clock edge, so the checks stay off for a
  // cycle in which it was sampled low as well as while it is low
  logic rst_n_seen_r;
  logic checks_off;

  always @(posedge i_clk) rst_n_seen_r <= i_rst_n;

`ifdef FORMAL
  assign checks_off = !i_rst_n || !rst_n_seen_r;
`else
  // In simulation the checks also wait for the first reset, because the unit's reset register
  // powers up unknown and a coverage simulator judges disable iff before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  assign checks_off = !i_rst_n || !rst_n_seen_r || !checks_armed;
`endif

  a_resp_sent :
  assert property (@(posedge i_clk) disable iff (checks_off) e_resp_sent)
  else $error("itlb props: L2 TLB response for ID %0d that was not taken", i_l2_resp.id);

  a_id_free :
  assert property (@(posedge i_clk) disable iff (checks_off) p_id_free)
  else $error("itlb props: request reuses ID %0d before its response", o_l2_req.id);

  a_two_out :
  assert property (@(posedge i_clk) disable iff (checks_off) p_two_out)
  else $error("itlb props: more than two L2 TLB requests outstanding");

  a_page_once :
  assert property (@(posedge i_clk) disable iff (checks_off) p_page_once)
  else $error("itlb props: two live L2 TLB requests for one page");

  a_covered_match :
  assert property (@(posedge i_clk) disable iff (checks_off) !i_miss.valid || (unit_covered == covered))
  else $error("itlb props: the unit's page coverage of a miss differs from the entries");

  a_miss_request :
  assert property (@(posedge i_clk) disable iff (checks_off) p_miss_request)
  else $error("itlb props: accepted miss did not become a request of its page");

  a_dup_quiet :
  assert property (@(posedge i_clk) disable iff (checks_off) p_dup_quiet)
  else $error("itlb props: miss to an outstanding page sent a second request");

  a_stale_drop :
  assert property (@(posedge i_clk) disable iff (checks_off) p_stale_drop)
  else $error("itlb props: response after sfence.vma was used");

  a_live_use :
  assert property (@(posedge i_clk) disable iff (checks_off) p_live_use)
  else $error("itlb props: live L2 TLB response with ID %0d was lost", i_l2_resp.id);

  a_fill_page :
  assert property (@(posedge i_clk) disable iff (checks_off) p_fill_page)
  else $error("itlb props: fill written for another request's page");

  a_link_slot :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_link_slot)
  else $error("itlb props: miss slots differ from the requests seen");

  a_link_asid :
  assert property (@(posedge i_clk) disable iff (checks_off) p_link_asid)
  else $error("itlb props: ASID differs from the last satp write");

  a_link_req :
  assert property (@(posedge i_clk) disable iff (checks_off) p_link_req)
  else $error("itlb props: waiting request has no open ID");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (checks_off) p_req_stable)
  else $error("itlb props: L2 TLB request changed before it was taken");

  // The same rules written as sequences
  a_miss_request_seq :
  assert property (@(posedge i_clk) disable iff (checks_off)
      miss_take && !miss_dup |=> new_req && o_l2_req.vpn == $past(
      i_miss.vpn
  ) && o_l2_req.asid == $past(
      cur_asid_r
  ))
  else $error("itlb props: accepted miss did not become a request of its page");

  a_req_stable_seq :
  assert property (@(posedge i_clk) disable iff (checks_off)
      o_l2_req_valid && !i_l2_req_ready |=> o_l2_req_valid && $stable(
      o_l2_req
  ))
  else $error("itlb props: L2 TLB request changed before it was taken");
`endif

endmodule
