// Meeting counters of the directed runs, from the top ports and the observation points

// Each directed run names the meetings it was written for with +REQUIRE_<NAME> (the counter
// name in upper case), or with +REQUIRE_<NAME>=N for at least N. o_met drops while a required
// counter is below its minimum, and the back end refuses to pass then. No counter name is the start of another, because $test$plusargs matches
// prefixes.
module lk_meet_mon
  import lk_pkg::*;
  import lk_tb_pkg::first_lane;
  import lk_tb_pkg::bundle_fresh;
  import lk_tb_pkg::wrong_lane;
(
           lk_ifu_ports.monitor       ports,
    input  pred_block_t         [1:0] i_p2_pred,
    input  ftq_idx_t                  i_wr_idx,
    input  redirect_t                 i_win_redirect,
    input  p0_lookup_t                i_p2,
    input  p2_correct_t               i_correct,
    input  sel_write_t                i_sel_write,
    input  sel_write_t                i_sel_upd,
    input  l0_write_t                 i_l0_write,
    input  logic                      i_ftq_stall,
    input  int_redirect_t             i_align_redirect,
    input  int_redirect_t             i_dec_redirect,
    input  logic                      i_dropped_be,
    input  logic                      i_dropped_align,
    input  int unsigned               i_zero_sel_fills,
    input  int unsigned               i_ind_over_cond,
    input  probe_t                    i_probe,
    input  logic                      i_probe_ready,
    output logic                      o_met
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int TLB_IDS = 1 << L2TLB_ID_W;
  localparam int BEHIND_LINES = 4;
  // A pair in P2 was issued in P0 two cycles before, and a select write is seen by lookups
  // issued after its cycle
  localparam int SEL_SEEN_AFTER = 3;
  // A fill counts as squashed when a block that wanted its line was dropped this many cycles
  // before its AR or later
  localparam int SQUASH_WINDOW = 64;

  typedef logic [PADDR_W-LINE_OFF_W-1:0] pline_t;
  typedef logic [$bits(ftq_idx_t)+$bits(slot_t)-1:0] named_t;

  // Bytes a block in the FTQ may still fetch, with the halfword after it for a straddle. Under
  // Sv39 the physical pages of its first and last byte are kept from the cycle it was written.
  typedef struct {
    ftq_idx_t         idx;
    pc_t              first;
    pc_t              last;
    bit               mapped;
    bit               first_ok;
    bit               last_ok;
    logic [PPN_W-1:0] first_ppn;
    logic [PPN_W-1:0] last_ppn;
  } live_t;

  typedef struct packed {
    logic                   valid;
    logic                   exit_valid;
    slot_t                  exit_slot;
    slot_type_e [SLOTS-1:0] types;
  } written_t;

  string names[$] = '{
      "straddle_block",
      "straddle_line",
      "straddle_page",
      "itlb_upper",
      "call_ret_adjacent",
      "pop_push",
      "fence_rlast_behind",
      "sfence_walk",
      "satp_walk",
      "sfence_resp",
      "rlast_target",
      "rlast_squashed",
      "sv39_rlast_squashed",
      "redirect_onto_fill",
      "refill_again",
      "align_raised",
      "dec_raised",
      "be_align_meet",
      "be_dec_meet",
      "be_after_align",
      "be_after_dec",
      "be_then_older",
      "be_on_wrong_target",
      "dec_after_align",
      "false_exit_wide",
      "two_exits_seen",
      "jump_to_call",
      "call_to_jump",
      "restart_alone",
      "restart_pair",
      "redirect_follows",
      "pairs",
      "pair_call_ret",
      "misselects",
      "p2_at_redirect",
      "pair_at_redirect",
      "correct_at_redirect",
      "misselect_be",
      "misselect_align",
      "misselect_then_stall",
      "misselect_same_start",
      "be_pos1",
      "sel_upd_hit",
      "sel_upd_miss",
      "fills",
      "overrides",
      "fill_override",
      "align_pos1",
      "dec_pos1",
      "irq_after_pos1",
      "ar_stalled",
      "r_interleaved",
      "tlb_req_stalled",
      "tlb_resp_reordered",
      "dual_off_blocks",
      "pred_off_blocks",
      "sfence_by_va",
      "sfence_by_asid",
      "sfence_by_both",
      "dropped_misselect_be",
      "dropped_misselect_align",
      "l0_off_pairs",
      "l0_hits_restored",
      "prefetch_off_misses",
      "probes_restored",
      "spared_by_va",
      "spared_by_asid",
      "spared_by_both",
      "zero_sel_fills",
      "ind_over_cond"
  };

  int unsigned count[string];
  bit required[string];
  int unsigned minimum[string];
  int unsigned errors;
  longint cycle;

  // Port state
  bit refill_busy[IDS];
  pline_t refill_line[IDS];
  bit walk_busy[TLB_IDS];
  longint walk_order[TLB_IDS];
  int r_open_id;
  int fences;
  int installed_epoch[pline_t];
  longint tlb_seq;
  longint tlb_req_order[logic [VPN_W-1:0]];
  longint tlb_first_use[logic [VPN_W-1:0]];

  // Newest leaf installed, and the one a selective sfence.vma left alone
  typedef struct packed {
    logic              valid;
    logic [VPN_W-1:0]  vpn;
    logic [1:0]        level;
    logic [ASID_W-1:0] asid;
    logic              g;
  } leaf_t;

  leaf_t leaf_new;
  leaf_t leaf_spared;
  string spared_kind;
  logic [VPN_W-1:0] walk_vpn[TLB_IDS];
  logic [ASID_W-1:0] walk_asid[TLB_IDS];
  bit walk_stale[TLB_IDS];

  // Predicted stream
  written_t written[FTQ_ENTRIES][2];
  bit last_valid;
  pred_block_t last_block;
  bit exit_seen[pc_t];
  slot_t exit_slot_seen[pc_t];
  pc_t exit_next_seen[pc_t];
  longint sel_upd_cycle[sel_key_t];
  sel_entry_t sel_upd_entry[sel_key_t];
  bit sel_upd_confirmed[sel_key_t];
  bit misselect_event_due;
  bit misselect_last;
  bit restart_pending;
  bit redirect_last;
  bit internal_last;
  rd_src_e internal_src_last;

  // Blocks the FTQ holds, lines whose blocks a redirect dropped, and the translation in force
  live_t live[$];
  longint dropped_at[pline_t];
  longint refill_ar_cycle[IDS];
  priv_e priv;
  logic [3:0] satp_mode;
  logic [PPN_W-1:0] satp_root;

  // Order of accepted micro-ops, to tell which of two redirects names the older one
  longint accept_seq;
  longint seq_of[named_t];
  bit be_last;
  named_t be_last_named;

  // Bundle at decode's output, and a meeting in the cycle one with a wrong direct target first
  // showed there
  bit bundle_held;
  uop_t held_first;
  bit be_on_wrong_last;
  bit align_on_wrong_last;
  uop_t wrong_uop;
  pc_t wrong_target;

  // fectl as written at the ports, live for every block looked up after the next redirect
  bit dual_off;
  bit pred_off;
  bit dual_off_live;
  bit pred_off_live;
  bit blocks_since_reset;
  bit l0_off;
  bit l0_off_live;
  bit l0_was_off;
  bit prefetch_off;
  bit prefetch_off_live;
  bit prefetch_was_off;

  function automatic void bump(string name);
    if (!count.exists(name)) $fatal(1, "lk_meet_mon: unknown counter %s", name);
    count[name]++;
  endfunction

  function automatic void error(string message);
    errors++;
    $error("lk_meet_mon: cycle %0d: %s", cycle, message);
  endfunction

  initial begin
    errors = 0;
    cycle  = 0;
    foreach (names[i]) begin
      count[names[i]] = 0;
      required[names[i]] = $test$plusargs({"REQUIRE_", names[i].toupper()});
      minimum[names[i]] = 1;
      void'($value$plusargs({"REQUIRE_", names[i].toupper(), "=%d"}, minimum[names[i]]));
      foreach (names[j]) begin
        if (i != j && names[j].len() > names[i].len() && names[j].substr(
                0, names[i].len() - 1
            ) == names[i])
          $fatal(1, "lk_meet_mon: counter %s is the start of %s", names[i], names[j]);
      end
    end
    o_met = 1'b1;
    foreach (required[name]) if (required[name]) o_met = 1'b0;
  end

  function automatic bit accepted(int lane);
    return ports.uop_valid[lane] && ports.uop_ready && !ports.redirect_valid;
  endfunction

  function automatic pline_t line_of(logic [XLEN-1:0] addr);
    return addr[PADDR_W-1:LINE_OFF_W];
  endfunction

  // Delivered instructions: straddles and the ITLB miss on an upper half
  task automatic watch_uops();
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      uop_t u;
      logic [VPN_W-1:0] vpn;
      if (!accepted(lane)) continue;
      u   = ports.uop[lane];
      seq_of[{u.ftq, u.slot}] = ++accept_seq;
      vpn = u.pc[VADDR_W-1:PAGE_OFF_W];
      if (!tlb_first_use.exists(vpn) && tlb_req_order.exists(vpn)) tlb_first_use[vpn] = tlb_seq;
      if (u.exc.valid || u.rvc || u.slot != '0) continue;
      // A 32-bit instruction whose last halfword is slot 0 starts in the block before
      if (u.pc[PAGE_OFF_W-1:0] == 12'hffe) begin
        bump("straddle_page");
        if (tlb_req_order.exists(
                vpn + 1'b1
            ) && tlb_first_use.exists(
                vpn
            ) && tlb_first_use[vpn] < tlb_req_order[vpn+1'b1])
          bump("itlb_upper");
      end else if (u.pc[LINE_OFF_W-1:0] == 6'h3e) bump("straddle_line");
      else bump("straddle_block");
    end
  endtask

  function automatic bit bare();
    return !(satp_mode == 4'd8 && priv != PRIV_M);
  endfunction

  // Physical page of a virtual address, walked in the image's tables from the root a satp write
  // gave. A superpage leaf gives the 4 KiB page inside it.
  function automatic bit translate(pc_t va, logic [PPN_W-1:0] root, output logic [PPN_W-1:0] ppn);
    l2tlb_resp_t leaf;
    logic [VPN_W-1:0] vpn;
    logic [PPN_W-1:0] in_leaf;
    vpn  = va[VADDR_W-1:PAGE_OFF_W];
    leaf = u_l2tlb.walk(vpn, root);
    ppn  = '0;
    if (leaf.fault) return 0;
    in_leaf = (PPN_W'(1) << (9 * int'(leaf.level))) - 1'b1;
    ppn = leaf.ppn | (PPN_W'(vpn) & in_leaf);
    return 1;
  endfunction

  function automatic live_t map_block(ftq_idx_t idx, pc_t first, pc_t last, bit mapped,
                                      logic [PPN_W-1:0] root);
    live_t block;
    block = '{idx: idx, first: first, last: last, mapped: mapped, default: '0};
    if (block.mapped) begin
      block.first_ok = translate(first, root, block.first_ppn);
      block.last_ok  = translate(last, root, block.last_ppn);
    end
    return block;
  endfunction

  // Physical line of one virtual line of a block, none when its page faults
  function automatic bit block_line(live_t block, pc_t va, output pline_t line);
    bit in_first;
    line = line_of(64'(va));
    if (!block.mapped) return 1;
    in_first = va[PC_W-1:PAGE_OFF_W] == block.first[PC_W-1:PAGE_OFF_W];
    if (in_first ? !block.first_ok : !block.last_ok) return 0;
    line = {in_first ? block.first_ppn : block.last_ppn, va[PAGE_OFF_W-1:LINE_OFF_W]};
    return 1;
  endfunction

  function automatic bit live_covers(pline_t line);
    foreach (live[i]) begin
      for (pc_t va = live[i].first & ~pc_t'(63); va <= live[i].last; va += 64) begin
        pline_t held;
        if (block_line(live[i], va, held) && held == line) return 1;
      end
    end
    return 0;
  endfunction

  function automatic void note_dropped(live_t block, pc_t first, pc_t last);
    for (pc_t va = first & ~pc_t'(63); va <= last; va += 64) begin
      pline_t line;
      if (block_line(block, va, line)) dropped_at[line] = cycle;
    end
  endfunction

  // The line's fill lost the block it was wanted for, no block left in the FTQ after this
  // cycle's redirect covers it, and the restart does not fetch from it. A back-end redirect
  // and a satp write of this cycle set the mode of the target.
  function automatic bit fill_squashed(pline_t line, pc_t target);
    int id;
    live_t restart;
    pline_t near;
    priv_e target_priv;
    logic [3:0] target_mode;
    logic [PPN_W-1:0] target_root;
    id = int'(ports.r.id);
    if (!dropped_at.exists(line) || dropped_at[line] + SQUASH_WINDOW < refill_ar_cycle[id])
      return 0;
    target_priv = ports.redirect_valid ? ports.redirect.priv : priv;
    target_mode = satp_mode;
    target_root = satp_root;
    if (ports.csr_valid && ports.csr.addr == CSR_SATP) begin
      target_mode = ports.csr.data[63:60];
      target_root = ports.csr.data[PPN_W-1:0];
    end
    restart = map_block(
        i_win_redirect.ftq,
        target,
        target + pc_t'(64),
        target_mode == 4'd8 && target_priv != PRIV_M,
        target_root
    );
    for (pc_t va = target & ~pc_t'(63); va <= target + pc_t'(64); va += 64) begin
      if (block_line(restart, va, near) && near == line) return 0;
    end
    return !live_covers(line);
  endfunction

  // Blocks written into the FTQ, and those a winning redirect drops or cuts
  task automatic watch_live();
    if (i_win_redirect.valid) begin
      int at;
      at = -1;
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (live[i].idx == i_win_redirect.ftq) begin
          at = i;
          break;
        end
      end
      for (int i = live.size() - 1; i > at; i--) begin
        note_dropped(live[i], live[i].first, live[i].last);
        live.delete(i);
      end
      if (at >= 0) begin
        pc_t cut;
        cut = live[at].first + pc_t'(2 * int'(i_win_redirect.slot) + 2);
        if (cut < live[at].last) begin
          note_dropped(live[at], cut, live[at].last);
          live[at].last = cut;
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      ftq_idx_t idx;
      if (!i_p2_pred[k].valid) continue;
      idx = i_wr_idx;
      idx.pos = 1'(k);
      for (int i = live.size() - 1; i >= 0; i--) if (live[i].idx == idx) live.delete(i);
      live.push_back(map_block(
                     idx,
                     i_p2_pred[k].start,
                     i_p2_pred[k].start + pc_t'(2 * int'(i_p2_pred[k].nslots) + 2),
                     !bare(),
                     satp_root
                     ));
    end
  endtask

  function automatic string describe_uop(uop_t u);
    return $sformatf(
        "pc %h (ftq %0d.%0d slot %0d) predicted to %h",
        u.pc,
        u.ftq.entry,
        u.ftq.pos,
        u.slot,
        u.pred_next
    );
  endfunction

  // Back-end and align redirects in the cycle a bundle with a wrong direct target first shows
  // at decode's output. Decode would raise its own redirect for it one cycle later.
  task automatic watch_dec_target();
    int first;
    int wrong;
    pc_t target;

    // Outcome of last cycle's meeting
    if (be_on_wrong_last && i_dec_redirect.valid)
      error($sformatf(
            "decode raised a redirect (ftq %0d.%0d slot %0d to %h) after the back end redirected in the cycle %s first showed",
            i_dec_redirect.ftq.entry,
            i_dec_redirect.ftq.pos,
            i_dec_redirect.slot,
            i_dec_redirect.target,
            describe_uop(
                wrong_uop
            )
            ));
    if (align_on_wrong_last && !ports.redirect_valid) begin
      if (!i_dec_redirect.valid || !i_dec_redirect.taken || i_dec_redirect.refetch ||
          i_dec_redirect.ftq != wrong_uop.ftq || i_dec_redirect.slot != wrong_uop.slot ||
          i_dec_redirect.target != wrong_target)
        error($sformatf(
              "after an align redirect met %s, decode raised %0d (ftq %0d.%0d slot %0d taken %0d refetch %0d to %h), expected a taken redirect at it to %h",
              describe_uop(
                  wrong_uop
              ),
              i_dec_redirect.valid,
              i_dec_redirect.ftq.entry,
              i_dec_redirect.ftq.pos,
              i_dec_redirect.slot,
              i_dec_redirect.taken,
              i_dec_redirect.refetch,
              i_dec_redirect.target,
              wrong_target
              ));
      else if (!i_win_redirect.valid || i_win_redirect.src != SRC_DEC)
        error($sformatf(
              "decode's redirect for %s lost to source %s in the cycle after an align redirect",
              describe_uop(
                  wrong_uop
              ),
              i_win_redirect.valid ? i_win_redirect.src.name() : "none"
              ));
      else bump("dec_after_align");
    end
    be_on_wrong_last = 0;
    align_on_wrong_last = 0;

    // A bundle is new unless last cycle's one is still waiting
    first = first_lane(ports.uop_valid);
    wrong = wrong_lane(ports.uop_valid, ports.uop, target);
    if (bundle_fresh(ports.uop_valid, ports.uop, bundle_held, held_first) && wrong >= 0) begin
      wrong_uop = ports.uop[wrong];
      wrong_target = target;
      if (ports.redirect_valid) begin
        if (!i_win_redirect.valid || i_win_redirect.src != SRC_BE)
          error($sformatf(
                "a back-end redirect did not win in the cycle %s first showed",
                describe_uop(
                    wrong_uop
                )
                ));
        bump("be_on_wrong_target");
        be_on_wrong_last = 1;
      end else if (i_win_redirect.valid && i_win_redirect.src == SRC_ALIGN)
        align_on_wrong_last = 1;
    end
    bundle_held = first >= 0 && !ports.uop_ready && !ports.redirect_valid;
    if (first >= 0) held_first = ports.uop[first];
  endtask

  // AXI and L2 TLB traffic against redirects and CSR writes
  task automatic watch_ports();
    bit walk_out;
    bit last_beat;
    pline_t last_line;
    walk_out = 1'b0;
    foreach (walk_busy[id]) walk_out |= walk_busy[id];
    last_beat = ports.rvalid && ports.rready && ports.r.last && refill_busy[int'(ports.r.id)];
    last_line = refill_line[int'(ports.r.id)];

    if (ports.redirect_valid) begin
      pline_t target;
      target = line_of(ports.redirect.target);
      if (ports.redirect.kind == RD_FENCE_I && last_beat && last_line >= target &&
          last_line <= target + pline_t'(BEHIND_LINES))
        bump("fence_rlast_behind");
      if (ports.redirect.kind == RD_SFENCE && walk_out) bump("sfence_walk");
      if (ports.redirect.kind == RD_SFENCE && ports.tlb_resp_valid) bump("sfence_resp");
      if (ports.redirect.kind == RD_SFENCE) begin
        case ({
          ports.redirect.sfence.addr_valid, ports.redirect.sfence.asid_valid
        })
          2'b10:   bump("sfence_by_va");
          2'b01:   bump("sfence_by_asid");
          2'b11:   bump("sfence_by_both");
          default: ;
        endcase
      end
      if (last_beat && last_line == target) bump("rlast_target");
      foreach (refill_busy[id]) begin
        if (refill_busy[id] && refill_line[id] == target) begin
          bump("redirect_onto_fill");
          break;
        end
      end
      if (i_align_redirect.valid) bump("be_align_meet");
      if (i_dec_redirect.valid) bump("be_dec_meet");
      if (internal_last && internal_src_last == SRC_ALIGN) bump("be_after_align");
      if (internal_last && internal_src_last == SRC_DEC) bump("be_after_dec");

      if (ports.redirect.ftq.pos) bump("be_pos1");
      if (ports.redirect.kind == RD_TRAP && ports.redirect.after && ports.redirect.ftq.pos)
        bump("irq_after_pos1");
    end
    if (i_win_redirect.valid && last_beat && fill_squashed(last_line, i_win_redirect.target)) begin
      bump("rlast_squashed");
      if (!bare()) bump("sv39_rlast_squashed");
    end
    if (ports.csr_valid && ports.csr.addr == CSR_SATP && walk_out) bump("satp_walk");
    if (i_align_redirect.valid) bump("align_raised");
    if (i_dec_redirect.valid) bump("dec_raised");

    // Refills, counted before the fence.i of this cycle drops them
    if (last_beat) begin
      if (ports.r.resp == 2'b00 && !(ports.redirect_valid && ports.redirect.kind == RD_FENCE_I))
        installed_epoch[last_line] = fences;
      refill_busy[int'(ports.r.id)] = 0;
    end
    if (ports.arvalid && ports.arready) begin
      pline_t line;
      line = line_of(64'(ports.ar.addr));
      refill_ar_cycle[int'(ports.ar.id)] = cycle;
      if (installed_epoch.exists(line) && installed_epoch[line] == fences) bump("refill_again");
      refill_busy[int'(ports.ar.id)] = 1;
      refill_line[int'(ports.ar.id)] = line;
    end
    if (ports.redirect_valid && ports.redirect.kind == RD_FENCE_I) fences++;

    // Slave backpressure, interleaved beats and responses out of request order
    if (ports.arvalid && !ports.arready) bump("ar_stalled");
    if (ports.rvalid && ports.rready) begin
      if (r_open_id >= 0 && r_open_id != int'(ports.r.id)) bump("r_interleaved");
      r_open_id = ports.r.last ? -1 : int'(ports.r.id);
    end
    if (ports.tlb_req_valid && !ports.tlb_req_ready) bump("tlb_req_stalled");
    if (ports.tlb_resp_valid) begin
      foreach (walk_busy[id]) begin
        if (id != int'(ports.tlb_resp.id) && walk_busy[id] &&
            walk_order[id] < walk_order[int'(ports.tlb_resp.id)])
          bump("tlb_resp_reordered");
      end
      walk_busy[ports.tlb_resp.id] = 0;
    end
    if (ports.tlb_req_valid && ports.tlb_req_ready) begin
      walk_busy[ports.tlb_req.id] = 1;
      tlb_seq++;
      walk_order[ports.tlb_req.id] = tlb_seq;
      tlb_req_order[ports.tlb_req.vpn] = tlb_seq;
      tlb_first_use.delete(ports.tlb_req.vpn);
    end
    if ((ports.redirect_valid && ports.redirect.kind == RD_SFENCE) ||
        (ports.csr_valid && ports.csr.addr == CSR_SATP)) begin
      tlb_req_order.delete();
      tlb_first_use.delete();
    end

    // A back-end redirect after one that named a younger micro-op
    if (ports.redirect_valid) begin
      named_t named;
      named = {ports.redirect.ftq, ports.redirect.slot};
      if (be_last && seq_of.exists(named) && seq_of.exists(be_last_named) &&
          seq_of[named] < seq_of[be_last_named])
        bump("be_then_older");
      be_last_named = named;
      priv = ports.redirect.priv;
    end
    be_last = ports.redirect_valid;
    internal_last = i_win_redirect.valid && i_win_redirect.src != SRC_BE;
    internal_src_last = i_win_redirect.src;
    if (ports.csr_valid && ports.csr.addr == CSR_SATP) begin
      satp_mode = ports.csr.data[63:60];
      satp_root = ports.csr.data[PPN_W-1:0];
    end
  endtask

  function automatic bit leaf_covers(leaf_t leaf, logic [VPN_W-1:0] vpn);
    int shift;
    shift = 9 * int'(leaf.level);
    return leaf.valid && (leaf.vpn >> shift) == (vpn >> shift);
  endfunction

  function automatic bit sfence_names(sfence_t op, leaf_t leaf);
    bit addr_hit;
    bit asid_hit;
    addr_hit = leaf_covers(leaf, VPN_W'(op.addr >> PAGE_OFF_W));
    asid_hit = !leaf.g && leaf.asid == op.asid;
    if (op.addr_valid && op.asid_valid) return addr_hit && asid_hit;
    if (op.addr_valid) return addr_hit;
    if (op.asid_valid) return asid_hit;
    return 1'b1;
  endfunction

  // A leaf kept by a selective sfence.vma that fetch then uses without a new request
  task automatic watch_spared();
    bit sfence;
    sfence = ports.redirect_valid && ports.redirect.kind == RD_SFENCE;
    if (ports.tlb_resp_valid) begin
      int id;
      id = int'(ports.tlb_resp.id);
      if (!walk_stale[id] && !sfence && !ports.tlb_resp.fault && ports.tlb_resp.x)
        leaf_new = '{
            valid: 1'b1,
            vpn: walk_vpn[id],
            level: ports.tlb_resp.level,
            asid: walk_asid[id],
            g: ports.tlb_resp.g
        };
      walk_stale[id] = 1;
    end
    if (sfence) begin
      sfence_t op;
      op = ports.redirect.sfence;
      foreach (walk_stale[id]) walk_stale[id] = 1;
      leaf_spared = '0;
      if ((op.addr_valid || op.asid_valid) && leaf_new.valid && !sfence_names(op, leaf_new)) begin
        leaf_spared = leaf_new;
        spared_kind = op.addr_valid ? (op.asid_valid ? "spared_by_both" : "spared_by_va") :
            "spared_by_asid";
      end else leaf_new = '0;
    end
    if (ports.csr_valid && ports.csr.addr == CSR_SATP) begin
      leaf_new = '0;
      leaf_spared = '0;
    end
    if (ports.tlb_req_valid && ports.tlb_req_ready) begin
      walk_vpn[ports.tlb_req.id]   = ports.tlb_req.vpn;
      walk_asid[ports.tlb_req.id]  = ports.tlb_req.asid;
      walk_stale[ports.tlb_req.id] = 0;
      if (leaf_covers(leaf_spared, ports.tlb_req.vpn)) leaf_spared = '0;
    end
    for (int lane = 0; lane < DEC_WIDTH; lane++) begin
      logic [VPN_W-1:0] vpn;
      vpn = ports.uop[lane].pc[VADDR_W-1:PAGE_OFF_W];
      if (accepted(lane) && !ports.uop[lane].exc.valid && leaf_covers(leaf_spared, vpn)) begin
        bump(spared_kind);
        leaf_spared = '0;
      end
    end
  endtask

  // One block of the predicted stream, in order
  task automatic watch_block(pred_block_t blk, ftq_idx_t idx);
    written[idx.entry][idx.pos] = '{
        valid: 1'b1,
        exit_valid: blk.exit_valid,
        exit_slot: blk.exit_slot,
        types: blk.types
    };
    if (blk.ras_op == RAS_POP_PUSH) bump("pop_push");
    if (last_valid && last_block.ras_op == RAS_PUSH && blk.start == last_block.next &&
        blk.ras_op == RAS_POP)
      bump("call_ret_adjacent");
    if (blk.exit_valid) begin
      if (exit_seen.exists(
              blk.start
          ) && exit_slot_seen[blk.start] != blk.exit_slot && exit_next_seen[blk.start] == blk.next)
        bump("two_exits_seen");
      exit_seen[blk.start] = 1;
      exit_slot_seen[blk.start] = blk.exit_slot;
      exit_next_seen[blk.start] = blk.next;
    end
    last_valid = 1;
    last_block = blk;
  endtask

  task automatic watch_predictor();
    ftq_idx_t idx;
    bit misselect;

    // The first pair after a restart, with the restart block alone or with a second block
    if (restart_pending && i_p2_pred[0].valid) begin
      if (i_p2_pred[1].valid) bump("restart_pair");
      else bump("restart_alone");
      restart_pending = 0;
    end
    if (i_win_redirect.valid) restart_pending = 1;

    // A redirect that wins in the cycle after another one
    if (i_win_redirect.valid && redirect_last) bump("redirect_follows");
    redirect_last = i_win_redirect.valid;

    // Predictor and dual-block bits of fectl. A write before the first block after reset,
    // or a redirect after the write, makes them hold for every later block.
    if (ports.csr_valid && ports.csr.addr == CSR_FECTL) begin
      dual_off = ports.csr.data[FECTL_DUAL_OFF];
      pred_off = ports.csr.data[FECTL_PRED_OFF];
      dual_off_live = dual_off && !blocks_since_reset;
      pred_off_live = pred_off && !blocks_since_reset;
      l0_off = ports.csr.data[FECTL_L0_OFF];
      prefetch_off = ports.csr.data[FECTL_PREFETCH_OFF];
      l0_off_live = l0_off && l0_off_live;
      prefetch_off_live = prefetch_off && prefetch_off_live;
    end
    if (i_win_redirect.valid) begin
      dual_off_live = dual_off;
      pred_off_live = pred_off;
      l0_off_live = l0_off;
      prefetch_off_live = prefetch_off;
      if (l0_off) l0_was_off = 1;
      if (prefetch_off) prefetch_was_off = 1;
    end

    // With the L0 off no pair reaches P2 from an L0 hit, so P2 corrects after every write
    if (l0_off_live && i_p2_pred[0].valid) begin
      bump("l0_off_pairs");
      if (!i_correct.valid)
        error($sformatf(
              "block %h written without a correction while the L0 is off", i_p2_pred[0].start));
    end
    if (l0_was_off && !l0_off_live && !l0_off && i_p2_pred[0].valid && !i_correct.valid)
      bump("l0_hits_restored");

    // With prefetch off the FTQ sends the cache no probe
    if (prefetch_off_live && i_probe.valid && i_probe_ready)
      error($sformatf("probe of line %h taken while prefetch is off", i_probe.line));
    if (prefetch_off_live && ports.events.icache_miss) bump("prefetch_off_misses");
    if (prefetch_was_off && !prefetch_off_live && !prefetch_off && i_probe.valid && i_probe_ready)
      bump("probes_restored");
    if (!i_win_redirect.valid) begin
      if (dual_off_live && i_p2_pred[1].valid)
        error($sformatf(
              "second block %h written after %h with the dual-block bit of fectl set",
              i_p2_pred[1].start,
              i_p2_pred[0].start
              ));
      for (int k = 0; k < 2; k++) begin
        if (pred_off_live && i_p2_pred[k].valid && i_p2_pred[k].exit_valid)
          error($sformatf(
                "block %h predicted to exit at slot %0d with the predictor off",
                i_p2_pred[k].start,
                i_p2_pred[k].exit_slot
                ));
      end
      if (dual_off_live && i_p2_pred[0].valid) bump("dual_off_blocks");
      if (pred_off_live && i_p2_pred[0].valid) bump("pred_off_blocks");
    end
    if (i_p2_pred[0].valid) blocks_since_reset = 1;

    // Blocks written into the FTQ, position 0 then 1
    idx = i_wr_idx;
    if (i_p2_pred[0].valid) begin
      idx.pos = 1'b0;
      watch_block(i_p2_pred[0], idx);
    end
    if (i_p2_pred[1].valid) begin
      idx.pos = 1'b1;
      watch_block(i_p2_pred[1], idx);
    end
    if (i_p2_pred[0].valid && i_p2_pred[1].valid) begin
      bump("pairs");
      if (i_p2_pred[0].exit_valid && i_p2_pred[0].ras_op == RAS_PUSH &&
          i_p2_pred[1].ras_op == RAS_POP) begin
        pc_t ret_addr;
        bump("pair_call_ret");
        ret_addr = i_p2_pred[0].start + pc_t'(2 * i_p2_pred[0].exit_slot) + pc_t'(2);
        if (i_p2_pred[1].exit_valid && i_p2_pred[1].next != ret_addr)
          error($sformatf(
                "pair %h, %h: the return of the second block predicts %h, not the call's return address %h",
                i_p2_pred[0].start,
                i_p2_pred[1].start,
                i_p2_pred[1].next,
                ret_addr
                ));
      end
    end

    // The winning redirect drops the pair in P2, so nothing of it may be written
    if (i_win_redirect.valid && (i_p2_pred[0].valid || i_p2_pred[1].valid || i_correct.valid ||
                                 i_sel_write.valid || i_l0_write.valid))
      error($sformatf(
            "P2 wrote in the cycle a redirect won: blocks %b, correction %0d, select write %0d, L0 write %0d",
            {
              i_p2_pred[1].valid, i_p2_pred[0].valid
            },
            i_correct.valid,
            i_sel_write.valid,
            i_l0_write.valid
            ));
    if (i_win_redirect.valid && i_win_redirect.ftq.pos && i_win_redirect.src == SRC_ALIGN)
      bump("align_pos1");
    if (i_win_redirect.valid && i_win_redirect.ftq.pos && i_win_redirect.src == SRC_DEC)
      bump("dec_pos1");

    // P2 select writes that no misselect made are fills, also beside an override
    if (i_sel_write.valid && !(i_correct.valid && i_correct.misselect)) begin
      bump("fills");
      if (i_correct.valid) bump("fill_override");
    end
    if (i_correct.valid && !i_correct.misselect) bump("overrides");

    // Redirects that align raised at an exit it found changed
    if (i_win_redirect.valid && i_win_redirect.src == SRC_ALIGN) begin
      written_t blk;
      blk = written[i_win_redirect.ftq.entry][i_win_redirect.ftq.pos];
      if (i_win_redirect.refetch && i_win_redirect.clear_slots == 2'd2) bump("false_exit_wide");
      if (!i_win_redirect.refetch && blk.valid && blk.exit_valid &&
          blk.exit_slot == i_win_redirect.slot) begin
        if (blk.types[blk.exit_slot] == SLOT_JUMP && i_win_redirect.ras_op == RAS_PUSH)
          bump("jump_to_call");
        if (blk.types[blk.exit_slot] == SLOT_CALL && i_win_redirect.ras_op == RAS_NONE)
          bump("call_to_jump");
      end
    end

    // Misselects and what meets them
    if (i_win_redirect.valid && i_p2.valid) bump("p2_at_redirect");
    if (i_win_redirect.valid && i_p2.valid && i_p2.blk_valid[1]) bump("pair_at_redirect");
    if (i_win_redirect.valid && i_correct.valid) bump("correct_at_redirect");
    misselect = i_correct.valid && i_correct.misselect;
    if (misselect) begin
      bump("misselects");
      if (ports.redirect_valid) bump("misselect_be");
      if (i_win_redirect.valid && i_win_redirect.src == SRC_ALIGN) bump("misselect_align");
      if (i_p2.valid && i_p2.blk_valid[1] && i_correct.start[0] == i_p2.start[1])
        bump("misselect_same_start");
    end
    if (misselect_last && i_ftq_stall) bump("misselect_then_stall");

    // Pairs that would have misselected, dropped by a redirect without trace (lk_pred_monitor)
    if (i_dropped_be) bump("dropped_misselect_be");
    if (i_dropped_align) bump("dropped_misselect_align");

    // Corners the reference model counts from its own tables
    count["zero_sel_fills"] = i_zero_sel_fills;
    count["ind_over_cond"] = i_ind_over_cond;
    misselect_last = misselect && !i_ftq_stall;

    // The misselect event pulses one cycle after the misselect, and at no other time
    if (ports.events.misselect != misselect_event_due)
      error($sformatf("misselect event %0d, a misselect in the cycle before %0d",
                      ports.events.misselect, misselect_event_due));
    misselect_event_due = misselect;

    // An update-queue select write leaves its code invalid with count 0. P2 fills that find the
    // same code raise the count, and the one that reaches the level sets the valid bit. The first
    // pair predicted with that key after it that holds a second block is counted. Pairs before it
    // without one are passed over, because a confirmed L0 entry of the key can still give the
    // block alone once.
    if (i_p2.valid && i_p2.pred_valid && !i_win_redirect.valid &&
        sel_upd_cycle.exists(
            i_p2.sel_key
        ) && sel_upd_confirmed[i_p2.sel_key] &&
        cycle >= sel_upd_cycle[i_p2.sel_key] + SEL_SEEN_AFTER && i_p2.blk_valid[1]) begin
      if (misselect) bump("sel_upd_miss");
      else bump("sel_upd_hit");
      forget_sel_upd(i_p2.sel_key);
    end

    // Fills of the same code go on with the replacement, and one below the level (a fill that
    // found the block weak) takes back the valid bit. Any other code ends it.
    if (i_sel_write.valid && sel_upd_cycle.exists(i_sel_write.key)) begin
      sel_key_t key;
      key = i_sel_write.key;
      if (!same_code(i_sel_write.entry, sel_upd_entry[key]) ||
          cycle < sel_upd_cycle[key] + SEL_SEEN_AFTER)
        forget_sel_upd(key);
      else if (i_sel_write.entry.valid && !sel_upd_confirmed[key]) begin
        sel_upd_confirmed[key] = 1;
        sel_upd_cycle[key] = cycle;
      end else if (!i_sel_write.entry.valid) sel_upd_confirmed[key] = 0;
    end
    // A P2 write to the same entry in the same cycle is the one kept
    if (i_sel_upd.valid && !(i_sel_write.valid && i_sel_write.key == i_sel_upd.key)) begin
      sel_upd_cycle[i_sel_upd.key] = cycle;
      sel_upd_entry[i_sel_upd.key] = i_sel_upd.entry;
      sel_upd_confirmed[i_sel_upd.key] = 0;
    end
  endtask

  // The count rises with every confirming fill, so it is not part of the code
  function automatic bit same_code(sel_entry_t a, sel_entry_t b);
    a.valid = 1'b0;
    b.valid = 1'b0;
    a.conf = '0;
    b.conf = '0;
    return a == b;
  endfunction

  function automatic void forget_sel_upd(sel_key_t key);
    sel_upd_cycle.delete(key);
    sel_upd_entry.delete(key);
    sel_upd_confirmed.delete(key);
  endfunction

  task automatic reset_state();
    foreach (refill_busy[id]) refill_busy[id] = 0;
    foreach (walk_busy[id]) walk_busy[id] = 0;
    foreach (written[entry, pos]) written[entry][pos] = '0;
    installed_epoch.delete();
    tlb_req_order.delete();
    tlb_first_use.delete();
    sel_upd_cycle.delete();
    sel_upd_entry.delete();
    sel_upd_confirmed.delete();
    misselect_event_due = 0;
    live.delete();
    dropped_at.delete();
    foreach (refill_ar_cycle[id]) refill_ar_cycle[id] = 0;
    priv = PRIV_M;
    satp_mode = 4'd0;
    satp_root = '0;
    seq_of.delete();
    accept_seq = 0;
    be_last = 0;
    internal_last = 0;
    bundle_held = 0;
    be_on_wrong_last = 0;
    align_on_wrong_last = 0;
    last_valid = 0;
    misselect_last = 0;
    restart_pending = 1;
    redirect_last = 0;
    dual_off = 0;
    pred_off = 0;
    dual_off_live = 0;
    pred_off_live = 0;
    l0_off = 0;
    l0_off_live = 0;
    l0_was_off = 0;
    prefetch_off = 0;
    prefetch_off_live = 0;
    prefetch_was_off = 0;
    blocks_since_reset = 0;
    fences = 0;
    tlb_seq = 0;
    leaf_new = '0;
    leaf_spared = '0;
    foreach (walk_stale[id]) walk_stale[id] = 1;
    r_open_id = -1;
  endtask

  // The IFU ignores its inputs in the first cycle with i_rst_n high, as it is still in reset
  logic rst_n_q = 1'b0;

  always @(posedge ports.clk) begin
    cycle++;
    if (!ports.rst_n || !rst_n_q) reset_state();
    else begin
      watch_live();
      watch_uops();
      watch_ports();
      watch_spared();
      watch_dec_target();
      watch_predictor();
      o_met = 1'b1;
      foreach (required[name]) if (required[name] && count[name] < minimum[name]) o_met = 1'b0;
    end
    rst_n_q <= ports.rst_n;
  end

  final begin
    string line;
    line = "tb_ifu: MEET";
    foreach (names[i]) begin
      if (count[names[i]] != 0 || required[names[i]])
        line = {
          line,
          $sformatf(
              " %s %0d%s",
              names[i],
              count[names[i]],
              required[names[i]] ? $sformatf(
                  "*%0d", minimum[names[i]]
              ) : ""
          )
        };
    end
    $display("%s (*N required at least N times)", line);
    foreach (names[i]) begin
      if (required[names[i]] && count[names[i]] < minimum[names[i]])
        $display(
            "tb_ifu: FAIL meeting %s reached %0d times, fewer than the %0d required",
            names[i],
            count[names[i]],
            minimum[names[i]]
        );
    end
  end

endmodule
