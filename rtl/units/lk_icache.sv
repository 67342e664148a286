// Fetch stages F0 to F2 over the banked instruction cache. F0 takes a restart
// or an FTQ pair into a two-entry fetch queue and reads each pending half-line
// in its own bank, F1 translates, compares tags and selects the way, and F2
// hands the oldest entry to align once all its half-lines hold data or a fault.
// A half-line that misses waits in its entry for a fill buffer, and every
// younger entry waits behind it. F1 also checks the parity of every valid way
// it reads and invalidates bad ways, and a read that would hit one misses.
module lk_icache
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  redirect_t                     i_redirect,
    input  restart_t                      i_restart,
    input  fetch_req_t                    i_fetch_req,
    output logic                          o_fetch_ready,
    input  probe_t                        i_probe,
    output logic                          o_probe_ready,
    output tlb_lookup_t  [ITLB_PORTS-1:0] o_tlb_lookup,
    input  tlb_result_t  [ITLB_PORTS-1:0] i_tlb_result,
    output tlb_miss_t                     o_tlb_miss,
    input  logic                          i_tlb_miss_ready,
    output fetch_block_t [           1:0] o_block,
    input  logic                          i_block_ready,
    output logic                          o_axi_arvalid,
    input  logic                          i_axi_arready,
    output axi_ar_t                       o_axi_ar,
    input  logic                          i_axi_rvalid,
    output logic                          o_axi_rready,
    input  axi_r_t                        i_axi_r,
    output logic                          o_ev_miss,
    output logic                          o_ev_parity
);

  localparam int HALVES = IC_PAIR_HALVES;

  // Fetch queue
  logic [IC_ENTRIES-1:0] ent_valid_r;
  logic [IC_ENTRIES-1:0] ent_valid_nxt;
  block_ctl_t [IC_ENTRIES-1:0][1:0] blk_r;
  block_ctl_t [IC_ENTRIES-1:0][1:0] blk_nxt;
  logic [IC_ENTRIES-1:0][1:0][1:0][IC_HALF_BITS-1:0] data_r;
  logic [IC_ENTRIES-1:0][1:0][1:0] data_we_read;
  logic [IC_ENTRIES-1:0][1:0][1:0] data_we_fill;
  logic [IC_ENTRY_W-1:0] head_r;
  logic [IC_ENTRY_W-1:0] head_nxt;
  logic [IC_ENTRY_W:0] count_r;
  logic [IC_ENTRY_W:0] count_nxt;

  // F0
  logic flush;
  logic fence;
  logic restart_go;
  logic fetch_go;
  logic [IC_ENTRIES-1:0] ent_pend;
  logic pend_any;
  logic [IC_ENTRY_W-1:0] pend_id;
  logic [IC_ENTRY_W-1:0] tail;
  logic [IC_ENTRY_W-1:0] new_id;
  logic head_ready;
  logic leaving;
  logic room;
  logic grp_new;
  logic grp_valid;
  logic [IC_ENTRY_W-1:0] grp_id;
  pc_t [1:0] new_start;
  logic [1:0] new_bvalid;
  ftq_idx_t [1:0] new_ftq;
  pc_t [1:0] grp_start;
  logic [HALVES-1:0] cand;
  logic [HALVES-1:0][IC_HADDR_W-1:0] cand_addr;
  logic [HALVES-1:0] grant;
  logic [IC_TAG_BANKS-1:0] tag_busy;
  logic install_busy;
  logic [IC_BANKS-1:0] rd_en;
  logic [IC_BANKS-1:0][IC_ROW_W-1:0] rd_row;
  logic [IC_TAG_BANKS-1:0] fetch_tag_en;
  logic [IC_TAG_BANKS-1:0][IC_ROW_W-1:0] fetch_tag_row;
  logic [IC_TAG_BANKS-1:0] tag_rd_en;
  logic [IC_TAG_BANKS-1:0][IC_ROW_W-1:0] tag_rd_row;

  // Probe
  logic [1:0] probe_q_valid_r;
  line_t [1:0] probe_q_line_r;
  logic probe_accept;
  logic probe_go;
  logic [1:0] probe_bank;
  logic pf1_valid_r;
  line_t pf1_line_r;
  logic [IC_WAYS-1:0] probe_way_hit;
  logic probe_ok;

  // F1
  logic f1_valid_r;
  logic [IC_ENTRY_W-1:0] f1_id_r;
  logic [HALVES-1:0] f1_read_r;
  pc_t [1:0] f1_start;
  logic [1:0] tlb_fault;
  logic [1:0] tlb_hit;
  logic [HALVES-1:0][IC_HADDR_W-1:0] f1_addr;
  logic [HALVES-1:0][IC_WAYS-1:0] way_hit;
  logic [HALVES-1:0] hit;
  logic [HALVES-1:0][IC_WAY_W-1:0] hit_way;
  logic [IC_BANKS-1:0][IC_WAY_W-1:0] bank_way;
  logic [IC_BANKS-1:0][IC_HALF_BITS-1:0] bank_data;
  logic [HALVES-1:0][IC_HALF_BITS-1:0] half_data;
  way_touch_t [HALVES-1:0] touch;
  fill_req_t [IC_FILL_REQS-1:0] fill_req;
  fill_resp_t [IC_FILL_REQS-1:0] fill_resp;
  logic [IC_FILL_REQS-1:0] fill_alloc;
  logic [IC_FILL_REQS-1:0][IC_SET_W-1:0] meta_set;
  logic [IC_FILL_REQS-1:0][IC_WAYS-1:0] meta_valid;
  logic [IC_BANKS-1:0][IC_ROW_W-1:0] f1_bank_row;
  logic [IC_TAG_BANKS-1:0][IC_ROW_W-1:0] f1_tag_row;
  logic [IC_BANKS-1:0][IC_WAYS-1:0][IC_HALF_WORDS-1:0] bank_parity;
  logic [IC_TAG_BANKS-1:0][IC_WAYS-1:0] tag_parity;

  // F1 parity and multiple-hit check
  logic [IC_BANKS-1:0][IC_WAYS-1:0] data_bad;
  logic [IC_TAG_BANKS-1:0][IC_WAYS-1:0] tag_bad;
  logic [IC_TAG_BANKS-1:0][IC_WAYS-1:0][IC_WAYS-1:0] same_tag;
  logic [IC_FILL_REQS-1:0] req_read;
  logic [IC_FILL_REQS-1:0][1:0] req_tag_bank;
  logic [IC_FILL_REQS-1:0][IC_WAYS-1:0] way_bad;
  logic [HALVES-1:0][IC_WAYS-1:0] way_kill;
  way_inval_t [IC_FILL_REQS-1:0] inval;

  // Arrays
  logic [IC_BANKS-1:0][IC_WAYS-1:0][IC_HALF_BITS-1:0] ram_data;
  logic [IC_TAG_BANKS-1:0][IC_TAG_ROW_W-1:0] ram_tags;

  // Fill completion and install
  logic fill_tag_read;
  logic [IC_SET_W-1:0] fill_tag_read_set;
  fill_done_t fill_fwd;
  logic [IC_LINE_BITS-1:0] fill_fwd_line;
  fill_done_t fill_done;
  logic [IC_LINE_BITS-1:0] fill_line;
  logic install;
  logic [IC_WAY_W-1:0] victim_way;
  logic [IC_TAG_ROW_W-1:0] install_tag_row;
  logic [IC_LINE_WORDS-1:0] install_data_parity;

  // ITLB miss and events
  logic tlb_wait_any;
  logic [IC_ENTRY_W-1:0] tlb_wait_id;
  logic tlb_wait_blk;
  logic tlb_ack;
  logic [1:0] ev_new;
  logic [IC_EV_W-1:0] ev_count_r;

  // Half-line address of half j of a block. The second half never crosses a
  // page because a block is cut at the page end.
  function automatic logic [IC_HADDR_W-1:0] half_addr(logic [IC_HADDR_W-1:0] first, logic j);
    return {first[IC_HADDR_W-1:7], first[6:0] + 7'(j)};
  endfunction

  function automatic logic has_second(logic [PAGE_OFF_W-1:1] offset);
    return (offset[4:1] != 4'd0) && (offset[PAGE_OFF_W-1:5] != 7'h7f);
  endfunction

  function automatic logic [SLOT_CNT_W-1:0] block_slots(logic [PAGE_OFF_W-1:1] offset);
    if (offset[PAGE_OFF_W-1:5] == 7'h7f) return SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(offset[4:1]);
    return SLOT_CNT_W'(SLOTS);
  endfunction

  // Redirect and restart
  assign flush = i_redirect.valid || i_restart.valid;
  assign fence = i_redirect.valid && (i_redirect.kind == RD_FENCE_I) && (i_redirect.src == SRC_BE);
  assign restart_go = i_restart.valid && !i_restart.bad;

  // Oldest entry with a half-line waiting for a read
  for (genvar e = 0; e < IC_ENTRIES; e++) begin : g_pend
    logic [1:0][1:0] pend;
    for (genvar k = 0; k < 2; k++) begin : g_blk
      for (genvar j = 0; j < 2; j++) begin : g_half
        assign pend[k][j] = (blk_r[e][k].state[j] == HL_PEND);
      end
    end
    assign ent_pend[e] = ent_valid_r[e] && |pend;
  end

  assign pend_any = |ent_pend;
  assign pend_id  = ent_pend[head_r] ? head_r : ~head_r;
  assign tail     = head_r + count_r[IC_ENTRY_W-1:0];

  // Delivery of the oldest entry
  always_comb begin
    head_ready = ent_valid_r[head_r];
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < 2; j++) begin
        if (blk_r[head_r][k].state[j] != HL_DONE) head_ready = 1'b0;
      end
    end
  end

  assign leaving       = head_ready && i_block_ready;
  assign room          = (count_r < (IC_ENTRY_W + 1)'(IC_ENTRIES)) || leaving;
  assign fetch_go      = !flush && !pend_any && room && i_fetch_req.valid;
  assign o_fetch_ready = i_rst_n && !flush && !pend_any && room;

  // F0 group: a restart, the oldest entry with pending reads, or a new pair
  assign grp_new       = restart_go || fetch_go;
  assign grp_valid     = grp_new || (!flush && pend_any);
  assign new_id        = flush ? '0 : tail;
  assign grp_id        = grp_new ? new_id : pend_id;

  assign new_start[0]  = restart_go ? i_restart.pc : i_fetch_req.start[0];
  assign new_start[1]  = i_fetch_req.start[1];
  assign new_bvalid    = restart_go ? 2'b01 : i_fetch_req.blk_valid;
  assign new_ftq[0]    = restart_go ? i_restart.ftq : '{entry: i_fetch_req.entry, pos: 1'b0};
  assign new_ftq[1]    = '{entry: i_fetch_req.entry, pos: 1'b1};

  for (genvar k = 0; k < 2; k++) begin : g_grp
    assign grp_start[k] = grp_new ? new_start[k] : blk_r[pend_id][k].start;
    for (genvar j = 0; j < 2; j++) begin : g_half
      assign cand_addr[2*k+j] = half_addr(grp_start[k][PC_W-1:5], 1'(j));
      assign cand[2*k+j] = grp_new ? new_bvalid[k] && ((j == 0) || has_second(
          new_start[k][PAGE_OFF_W-1:1]
      )) : grp_valid && (blk_r[pend_id][k].state[j] == HL_PEND);
    end
  end

  // Banks taken by the install. A line's two data banks sit under the tag
  // bank of its set, so a busy tag bank also keeps reads off those data banks.
  assign install_busy = fill_done.valid && !fill_done.err && !fill_done.dropped;
  for (genvar t = 0; t < IC_TAG_BANKS; t++) begin : g_tag_busy
    assign tag_busy[t] = (install_busy && (fill_done.set[1:0] == 2'(t))) ||
                         (fill_tag_read && (fill_tag_read_set[1:0] == 2'(t)));
  end

  // Bank grants in age order. Identical half-lines share one read, and a
  // later half-line that needs a taken bank for another row waits a cycle.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      logic [2:0] bank;
      logic [1:0] tbank;
      bank     = cand_addr[h][2:0];
      tbank    = cand_addr[h][2:1];
      grant[h] = cand[h] && !tag_busy[tbank];
      for (int g = 0; g < h; g++) begin
        if (grant[g] && (cand_addr[g][2:0] == bank) && (cand_addr[g] != cand_addr[h])) begin
          grant[h] = 1'b0;
        end
        if (grant[g] && (cand_addr[g][2:1] == tbank) &&
            (cand_addr[g][8:1] != cand_addr[h][8:1])) begin
          grant[h] = 1'b0;
        end
      end
    end
  end

  // RAM addresses
  always_comb begin
    rd_en         = '0;
    rd_row        = '0;
    fetch_tag_en  = '0;
    fetch_tag_row = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (grant[h]) begin
        rd_en[cand_addr[h][2:0]]         = 1'b1;
        rd_row[cand_addr[h][2:0]]        = cand_addr[h][8:3];
        fetch_tag_en[cand_addr[h][2:1]]  = 1'b1;
        fetch_tag_row[cand_addr[h][2:1]] = cand_addr[h][8:3];
      end
    end
  end

  always_comb begin
    tag_rd_en  = fetch_tag_en;
    tag_rd_row = fetch_tag_row;
    if (probe_go) begin
      tag_rd_en[probe_bank]  = 1'b1;
      tag_rd_row[probe_bank] = probe_q_line_r[0][IC_SET_W-1:2];
    end
    if (fill_tag_read) begin
      tag_rd_en[fill_tag_read_set[1:0]]  = 1'b1;
      tag_rd_row[fill_tag_read_set[1:0]] = fill_tag_read_set[IC_SET_W-1:2];
    end
  end

  // Probe queue of two lines, the head read in cycles that leave its tag bank
  // free. Ready only looks at the second entry, which keeps the F0 bank grants
  // off the FTQ's probe path.
  assign probe_bank = probe_q_line_r[0][1:0];
  assign probe_go = probe_q_valid_r[0] && !flush && !tag_busy[probe_bank] &&
      !fetch_tag_en[probe_bank];
  assign o_probe_ready = i_rst_n && !flush && !probe_q_valid_r[1];
  assign probe_accept = i_probe.valid && o_probe_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      probe_q_valid_r <= '0;
      pf1_valid_r     <= 1'b0;
    end else begin
      if (probe_go) begin
        probe_q_valid_r <= {1'b0, probe_q_valid_r[1]};
        if (probe_accept) probe_q_valid_r[probe_q_valid_r[1]] <= 1'b1;
      end else if (probe_accept) begin
        probe_q_valid_r[probe_q_valid_r[0]] <= 1'b1;
      end
      pf1_valid_r <= probe_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_go) begin
      probe_q_line_r[0] <= probe_q_line_r[1];
      if (probe_accept) probe_q_line_r[probe_q_valid_r[1]] <= i_probe.line;
      pf1_line_r <= probe_q_line_r[0];
    end else if (probe_accept) begin
      probe_q_line_r[probe_q_valid_r[0]] <= i_probe.line;
    end
  end

  // F1 stage register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
      f1_id_r    <= '0;
      f1_read_r  <= '0;
    end else begin
      f1_valid_r <= grp_valid && |grant;
      f1_id_r    <= grp_id;
      f1_read_r  <= grant;
    end
  end

  lk_icache_data u_data (
      .i_clk        (i_clk),
      .i_rd_en      (rd_en & {IC_BANKS{i_rst_n}}),
      .i_rd_row     (rd_row),
      .o_rd_data    (ram_data),
      .i_tag_rd_en  (tag_rd_en & {IC_TAG_BANKS{i_rst_n}}),
      .i_tag_rd_row (tag_rd_row),
      .o_tag_rd_data(ram_tags),
      .i_wr_en      (install && i_rst_n),
      .i_wr_set     (fill_done.set),
      .i_wr_way     (victim_way),
      .i_wr_line    (fill_line),
      .i_wr_tag_row (install_tag_row)
  );

  // F1: translation
  for (genvar k = 0; k < 2; k++) begin : g_tlb
    assign f1_start[k] = blk_r[f1_id_r][k].start;
    assign o_tlb_lookup[k] = '{
            valid: f1_valid_r && |f1_read_r[2*k+:2],
            va_hi: f1_start[k][PC_W-1],
            vpn: f1_start[k][PC_W-2:PAGE_OFF_W]
        };
    assign tlb_fault[k] = (i_tlb_result[k].fault != FAULT_NONE);
    assign tlb_hit[k] = i_tlb_result[k].hit && !tlb_fault[k];
  end

  assign o_tlb_lookup[2] = '{
          valid: pf1_valid_r,
          va_hi: pf1_line_r[LINE_W-1],
          vpn: pf1_line_r[LINE_W-2:PAGE_OFF_W-LINE_OFF_W]
      };

  // F1: tag compare for every half-line read in the previous cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_f1
    logic [IC_TAG_ROW_W-1:0] tags;
    logic [       PPN_W-1:0] ppn;

    assign f1_addr[h]  = half_addr(f1_start[h/2][PC_W-1:5], 1'(h % 2));
    assign meta_set[h] = f1_addr[h][8:1];
    assign tags        = ram_tags[f1_addr[h][2:1]];
    assign ppn         = i_tlb_result[h/2].ppn;

    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      assign way_hit[h][w] = meta_valid[h][w] && !way_kill[h][w] &&
          (tags[w*IC_TAG_W+:IC_TAG_W] == ppn);
    end

    assign hit[h] = |way_hit[h];
    assign hit_way[h] = way_hit[h][1] ? 2'd1 : way_hit[h][2] ? 2'd2 : way_hit[h][3] ? 2'd3 : 2'd0;
    assign touch[h] = '{
            valid: f1_valid_r && f1_read_r[h] && tlb_hit[h/2] && hit[h] && !flush,
            set: f1_addr[h][8:1],
            way: hit_way[h]
        };
    assign fill_req[h] = '{
            valid: f1_valid_r && f1_read_r[h] && tlb_hit[h/2] && !hit[h],
            pline: {ppn, f1_addr[h][6:1]},
            set_hi: f1_addr[h][8:7]
        };
  end

  // F1: way select per bank, from the first half-line that read it. Half-lines
  // sharing a bank read share the page too, so they hit the same way.
  always_comb begin
    for (int b = 0; b < IC_BANKS; b++) begin
      bank_way[b] = '0;
      for (int h = HALVES - 1; h >= 0; h--) begin
        if (f1_read_r[h] && (f1_addr[h][2:0] == 3'(b))) bank_way[b] = hit_way[h];
      end
      bank_data[b] = ram_data[b][bank_way[b]];
    end
    for (int h = 0; h < HALVES; h++) begin
      half_data[h] = bank_data[f1_addr[h][2:0]];
    end
  end

  // F1: probe
  assign meta_set[IC_PROBE_REQ] = pf1_line_r[IC_SET_W-1:0];
  assign probe_ok = i_tlb_result[2].hit && (i_tlb_result[2].fault == FAULT_NONE);

  for (genvar w = 0; w < IC_WAYS; w++) begin : g_probe_way
    assign probe_way_hit[w] = meta_valid[IC_PROBE_REQ][w] && !way_bad[IC_PROBE_REQ][w] &&
        (ram_tags[pf1_line_r[1:0]][w*IC_TAG_W+:IC_TAG_W] == i_tlb_result[2].ppn);
  end

  // F1: rows read in F0, found again from the F1 addresses so that the F0
  // address nets carry no extra load
  always_comb begin
    f1_bank_row = '0;
    f1_tag_row  = '0;
    for (int h = HALVES - 1; h >= 0; h--) begin
      if (f1_read_r[h]) begin
        f1_bank_row[f1_addr[h][2:0]] = f1_addr[h][8:3];
        f1_tag_row[f1_addr[h][2:1]]  = f1_addr[h][8:3];
      end
    end
    if (pf1_valid_r) f1_tag_row[pf1_line_r[1:0]] = pf1_line_r[IC_SET_W-1:2];
  end

  // F1: parity of every way of each bank and tag bank read in F0. Only the
  // ways valid in the set read count, and the check needs no translation, so
  // it settles long before the tag compare and only masks its result.
  for (genvar b = 0; b < IC_BANKS; b++) begin : g_data_check
    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      logic [IC_HALF_WORDS-1:0] word_bad;
      for (genvar i = 0; i < IC_HALF_WORDS; i++) begin : g_word
        assign word_bad[i] = ^{ram_data[b][w][i*IC_WORD_BITS+:IC_WORD_BITS], bank_parity[b][w][i]};
      end
      assign data_bad[b][w] = |word_bad;
    end
  end

  for (genvar t = 0; t < IC_TAG_BANKS; t++) begin : g_tag_check
    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      assign tag_bad[t][w] = ^{ram_tags[t][w*IC_TAG_W+:IC_TAG_W], tag_parity[t][w]};
      for (genvar v = 0; v < IC_WAYS; v++) begin : g_other
        if (v == w) begin : g_self
          assign same_tag[t][w][v] = 1'b0;
        end else begin : g_pair
          assign same_tag[t][w][v] =
              (ram_tags[t][w*IC_TAG_W+:IC_TAG_W] == ram_tags[t][v*IC_TAG_W+:IC_TAG_W]);
        end
      end
    end
  end

  // Bad ways per requester: the four half-lines and the probe, which reads
  // tags only
  for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_req_check
    if (r == IC_PROBE_REQ) begin : g_probe
      assign req_read[r]     = pf1_valid_r;
      assign req_tag_bank[r] = pf1_line_r[1:0];
    end else begin : g_half
      assign req_read[r]     = f1_valid_r && f1_read_r[r];
      assign req_tag_bank[r] = f1_addr[r][2:1];
    end

    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      logic dup;
      logic bad_data;
      assign dup = |(same_tag[req_tag_bank[r]][w] & meta_valid[r]);
      if (r == IC_PROBE_REQ) begin : g_no_data
        assign bad_data = 1'b0;
      end else begin : g_data
        assign bad_data = data_bad[f1_addr[r][2:0]][w];
      end
      assign way_bad[r][w] = req_read[r] && meta_valid[r][w] &&
          (tag_bad[req_tag_bank[r]][w] || dup || bad_data);
    end

    assign inval[r] = '{set: meta_set[r], ways: way_bad[r]};
  end

  // A way found bad by one half-line misses for every half-line of its set.
  // Half-lines of one set read the same tag bank row, and those of another
  // set never meet a bad way of this one.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      way_kill[h] = '0;
      for (int g = 0; g < HALVES; g++) begin
        if (meta_set[g] == meta_set[h]) way_kill[h] = way_kill[h] | way_bad[g];
      end
    end
  end

  assign fill_req[IC_PROBE_REQ] = '{
          valid: pf1_valid_r && probe_ok && !(|probe_way_hit),
          pline: {i_tlb_result[2].ppn, pf1_line_r[LINE_OFF_W-1:0]},
          set_hi: pf1_line_r[IC_SET_W-1:LINE_OFF_W]
      };

  lk_icache_meta u_meta (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_clear              (fence),
      .i_rd_set             (meta_set),
      .o_rd_valid           (meta_valid),
      .i_bank_row           (f1_bank_row),
      .o_bank_parity        (bank_parity),
      .i_tag_row            (f1_tag_row),
      .o_tag_parity         (tag_parity),
      .i_inval              (inval),
      .i_touch              (touch),
      .i_victim_set         (fill_done.set),
      .o_victim_way         (victim_way),
      .i_install            (install),
      .i_install_set        (fill_done.set),
      .i_install_way        (victim_way),
      .i_install_tag_parity (^fill_done.ppn),
      .i_install_data_parity(install_data_parity)
  );

  lk_icache_fill u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fence       (fence),
      .i_alloc_enable(!flush),
      .i_req         (fill_req),
      .o_resp        (fill_resp),
      .o_alloc       (fill_alloc),
      .o_tag_read    (fill_tag_read),
      .o_tag_read_set(fill_tag_read_set),
      .o_fwd         (fill_fwd),
      .o_fwd_line    (fill_fwd_line),
      .o_done        (fill_done),
      .o_done_line   (fill_line),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_ar      (o_axi_ar),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_r       (i_axi_r)
  );

  // Install: the tag row read by the fill in the cycle before is rewritten
  // with the victim way replaced.
  assign install = install_busy && !fence;

  always_comb begin
    install_tag_row = ram_tags[fill_done.set[1:0]];
    install_tag_row[victim_way*IC_TAG_W+:IC_TAG_W] = fill_done.ppn;
    for (int i = 0; i < IC_LINE_WORDS; i++) begin
      install_data_parity[i] = ^fill_line[32*i+:32];
    end
  end

  // ITLB miss of the oldest block waiting for a translation
  always_comb begin
    tlb_wait_any = 1'b0;
    tlb_wait_id  = head_r;
    tlb_wait_blk = 1'b0;
    for (int n = 2 * IC_ENTRIES - 1; n >= 0; n--) begin
      logic [IC_ENTRY_W-1:0] e;
      logic                  k;
      e = head_r + IC_ENTRY_W'(n / 2);
      k = 1'(n % 2);
      if (ent_valid_r[e] && ((blk_r[e][k].state[0] == HL_TLB) ||
                             (blk_r[e][k].state[1] == HL_TLB))) begin
        tlb_wait_any = 1'b1;
        tlb_wait_id  = e;
        tlb_wait_blk = k;
      end
    end
  end

  assign o_tlb_miss = '{
          valid: i_rst_n && !flush && tlb_wait_any,
          vpn: blk_r[tlb_wait_id][tlb_wait_blk].start[PC_W-2:PAGE_OFF_W]
      };
  assign tlb_ack = o_tlb_miss.valid && i_tlb_miss_ready;

  // Fetch queue update
  always_comb begin
    ent_valid_nxt = ent_valid_r;
    blk_nxt       = blk_r;
    head_nxt      = head_r;
    count_nxt     = count_r;
    data_we_read  = '0;
    data_we_fill  = '0;
    ev_new        = '0;

    if (flush) begin
      ent_valid_nxt = '0;
      head_nxt      = '0;
      count_nxt     = '0;
    end else begin
      for (int e = 0; e < IC_ENTRIES; e++) begin
        for (int k = 0; k < 2; k++) begin
          for (int j = 0; j < 2; j++) begin
            // Translation retry after the miss request
            if (tlb_ack && (tlb_wait_id == IC_ENTRY_W'(e)) && (tlb_wait_blk == 1'(k)) &&
                (blk_r[e][k].state[j] == HL_TLB)) begin
              blk_nxt[e][k].state[j] = HL_PEND;
            end

            // Line handed over by a fill, and a fill freeing its buffer
            if (fill_fwd.valid && (blk_r[e][k].fill[j] == fill_fwd.id) &&
                (blk_r[e][k].state[j] == HL_FILL)) begin
              blk_nxt[e][k].state[j] = fill_fwd.dropped ? HL_PEND : HL_DONE;
              blk_nxt[e][k].err[j]   = fill_fwd.err;
              data_we_fill[e][k][j]  = !fill_fwd.dropped;
            end
            if (fill_done.valid && (blk_r[e][k].fill[j] == fill_done.id) &&
                (blk_r[e][k].state[j] == HL_HOLD)) begin
              blk_nxt[e][k].state[j] = HL_PEND;
            end
          end
        end
      end

      // F1 results
      if (f1_valid_r) begin
        for (int h = 0; h < HALVES; h++) begin
          if (f1_read_r[h]) begin
            if (tlb_fault[h/2]) begin
              blk_nxt[f1_id_r][h/2].state[h%2] = HL_DONE;
              blk_nxt[f1_id_r][h/2].fault      = i_tlb_result[h/2].fault;
            end else if (!tlb_hit[h/2]) begin
              blk_nxt[f1_id_r][h/2].state[h%2] = HL_TLB;
            end else if (hit[h]) begin
              blk_nxt[f1_id_r][h/2].state[h%2] = HL_DONE;
              data_we_read[f1_id_r][h/2][h%2]  = 1'b1;
            end else begin
              blk_nxt[f1_id_r][h/2].fill[h%2] = fill_resp[h].id;
              case (fill_resp[h].kind)
                FR_FILL: begin
                  blk_nxt[f1_id_r][h/2].state[h%2] = HL_FILL;
                  if (!blk_nxt[f1_id_r][h/2].missed) ev_new[h/2] = 1'b1;
                  blk_nxt[f1_id_r][h/2].missed = 1'b1;
                end
                FR_HOLD: blk_nxt[f1_id_r][h/2].state[h%2] = HL_HOLD;
                default: blk_nxt[f1_id_r][h/2].state[h%2] = HL_PEND;
              endcase
            end
          end
        end
      end

      // F0 reads of an entry already in the queue
      if (grp_valid && !grp_new) begin
        for (int h = 0; h < HALVES; h++) begin
          if (grant[h]) blk_nxt[pend_id][h/2].state[h%2] = HL_READ;
        end
      end

      if (leaving) begin
        ent_valid_nxt[head_r] = 1'b0;
        head_nxt              = head_r + 1'b1;
        count_nxt             = count_nxt - 1'b1;
      end
    end

    // New entry
    if (grp_new) begin
      ent_valid_nxt[new_id] = 1'b1;
      count_nxt             = count_nxt + 1'b1;
      for (int k = 0; k < 2; k++) begin
        blk_nxt[new_id][k].valid  = new_bvalid[k];
        blk_nxt[new_id][k].ftq    = new_ftq[k];
        blk_nxt[new_id][k].start  = new_start[k];
        blk_nxt[new_id][k].missed = 1'b0;
        blk_nxt[new_id][k].fault  = FAULT_NONE;
        blk_nxt[new_id][k].fill   = '0;
        blk_nxt[new_id][k].err    = '0;
        for (int j = 0; j < 2; j++) begin
          blk_nxt[new_id][k].state[j] = !cand[2*k+j] ? HL_DONE : grant[2*k+j] ? HL_READ : HL_PEND;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r <= '0;
      head_r      <= '0;
      count_r     <= '0;
    end else begin
      ent_valid_r <= ent_valid_nxt;
      head_r      <= head_nxt;
      count_r     <= count_nxt;
    end
  end

  // Block fields are only read under ent_valid_r
  always_ff @(posedge i_clk) begin
    blk_r <= blk_nxt;
    for (int e = 0; e < IC_ENTRIES; e++) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < 2; j++) begin
          if (data_we_read[e][k][j]) begin
            data_r[e][k][j] <= half_data[2*k+j];
          end else if (data_we_fill[e][k][j]) begin
            data_r[e][k][j] <= (blk_r[e][k].start[5] ^ 1'(j)) ?
                fill_fwd_line[IC_LINE_BITS-1:IC_HALF_BITS] : fill_fwd_line[IC_HALF_BITS-1:0];
          end
        end
      end
    end
  end

  // F2: rotate the two half-lines to the block start
  for (genvar k = 0; k < 2; k++) begin : g_out
    block_ctl_t                    blk;
    logic       [IC_HALF_BITS-1:0] rotated;
    logic       [  SLOT_CNT_W-1:0] nslots;

    assign blk = blk_r[head_r][k];
    assign rotated = IC_HALF_BITS'({data_r[head_r][k][1], data_r[head_r][k][0]} >>
                                   (16 * blk.start[4:1]));
    assign nslots = block_slots(blk.start[PAGE_OFF_W-1:1]);

    logic unused_blk;
    assign unused_blk = ^{blk.missed, blk.state, blk.fill};

    assign o_block[k].valid = head_ready && blk.valid;
    assign o_block[k].ftq = blk.ftq;
    assign o_block[k].start = blk.start;

    for (genvar i = 0; i < SLOTS; i++) begin : g_slot
      logic second;

      assign second = ({1'b0, blk.start[4:1]} + 5'(i)) >= 5'd16;
      assign o_block[k].half[i] = rotated[16*i+:16];
      assign o_block[k].half_valid[i] = (SLOT_CNT_W'(i) < nslots);
      assign o_block[k].fault[i] = (blk.fault != FAULT_NONE) ? blk.fault :
          blk.err[second] ? FAULT_ACCESS : FAULT_NONE;
    end
  end

  // Miss events, one pulse per block that starts or joins a fill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_count_r <= '0;
    end else begin
      ev_count_r <= ev_count_r + IC_EV_W'(ev_new[0]) + IC_EV_W'(ev_new[1]) -
          IC_EV_W'(ev_count_r != '0);
    end
  end

  // Parity event, registered to keep the check off the port budget
  logic ev_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_parity_r <= 1'b0;
    end else begin
      ev_parity_r <= |way_bad;
    end
  end

  assign o_ev_miss   = (ev_count_r != '0);
  assign o_ev_parity = ev_parity_r;

  logic unused_parity;
  logic unused_fields;
  assign unused_parity = ^{fill_fwd.set, fill_fwd.ppn};
  assign unused_fields = ^{fill_alloc, i_redirect.ftq, i_redirect.slot, i_redirect.taken,
                           i_redirect.after, i_redirect.refetch, i_redirect.clear_slots,
                           i_redirect.ras_op, i_redirect.target, i_redirect.priv,
                           i_redirect.sfence, i_restart.bad_pc, i_restart.bad_cause};

`ifndef SYNTHESIS
  for (genvar g = 0; g < HALVES; g++) begin : g_grant_check
    for (genvar h = g + 1; h < HALVES; h++) begin : g_pair
      a_one_row_per_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          grant[g] && grant[h] && (cand_addr[g][2:0] == cand_addr[h][2:0]) |->
          cand_addr[g] == cand_addr[h])
      else $error("lk_icache: two rows read from one bank");

      a_one_row_per_tag_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          grant[g] && grant[h] && (cand_addr[g][2:1] == cand_addr[h][2:1]) |->
          cand_addr[g][8:1] == cand_addr[h][8:1])
      else $error("lk_icache: two rows read from one tag bank");
    end
  end

  logic [IC_BANKS-1:0] data_busy;
  for (genvar b = 0; b < IC_BANKS; b++) begin : g_data_busy
    assign data_busy[b] = install_busy && (fill_done.set[1:0] == 2'(b >> 1));
  end

  a_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(rd_en & data_busy)))
  else $error("lk_icache: bank read while the install writes it");

  a_tag_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(fetch_tag_en & tag_busy)))
  else $error("lk_icache: tag bank read while the install uses it");

  a_probe_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) probe_q_valid_r[1] |-> probe_q_valid_r[0])
  else $error("lk_icache: probe queue holds its second entry alone");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= (IC_ENTRY_W + 1)'(IC_ENTRIES) &&
      $countones(
      ent_valid_r
  ) == int'(count_r))
  else $error("lk_icache: fetch queue count out of step");

  a_fetch_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_req.valid && o_fetch_ready |-> grp_new)
  else $error("lk_icache: fetch pair accepted without an entry");

  a_ev_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_count_r < IC_EV_W'((1 << IC_EV_W) - 2))
  else $error("lk_icache: miss event counter overflow");

  // Parity: an invalidated way is not hit in the next cycle, a read that
  // matches a bad way misses, and the event pulses with every invalidation
  way_inval_t [IC_FILL_REQS-1:0] inval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inval_r <= '0;
    else inval_r <= inval;
  end

  a_parity_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |way_bad |=> o_ev_parity)
  else $error("lk_icache: invalidation without a parity event");

  a_parity_event_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_parity |-> $past(|way_bad))
  else $error("lk_icache: parity event without an invalidation");

  for (genvar h = 0; h < HALVES; h++) begin : g_parity_check
    logic [IC_WAYS-1:0] tag_match;
    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      assign tag_match[w] = meta_valid[h][w] &&
          (ram_tags[f1_addr[h][2:1]][w*IC_TAG_W+:IC_TAG_W] == i_tlb_result[h/2].ppn);
    end

    a_one_way_hits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_read[h] && tlb_hit[h/2] |-> $onehot0(
        way_hit[h]
    ))
    else $error("lk_icache: half-line %0d hits two ways", h);

    a_bad_way_misses :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_read[h] && tlb_hit[h/2] && |(tag_match & way_bad[h]) |-> !hit[h] && fill_req[h].valid)
    else $error("lk_icache: half-line %0d hit a way with bad parity", h);

    for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_prev
      a_inval_not_hit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          req_read[h] && (meta_set[h] == inval_r[r].set) |-> (way_hit[h] & inval_r[r].ways) == '0)
      else $error("lk_icache: half-line %0d hit a way invalidated in the cycle before", h);
    end
  end

  for (genvar e = 0; e < IC_ENTRIES; e++) begin : g_entry_check
    for (genvar k = 0; k < 2; k++) begin : g_blk
      for (genvar j = 0; j < 2; j++) begin : g_half
        a_no_wait_on_dropped :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            ent_valid_r[e] && blk_r[e][k].state[j] == HL_FILL && fill_fwd.valid &&
            fill_fwd.id == blk_r[e][k].fill[j] |-> !fill_fwd.dropped)
        else $error("lk_icache: half-line waited on a dropped fill");
      end
    end
  end
`endif

endmodule
