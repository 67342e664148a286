// Fetch queue of the instruction cache, with F0 and F2. F0 takes a restart or
// an FTQ pair into a free entry, or goes back to the oldest entry with
// half-lines still waiting, and grants each half-line a read of its bank. The
// F1 results set the state of each half-line, and F2 hands the oldest entry to
// align once all its half-lines hold data or a fault.
module lk_icache_queue
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_flush,
    input  restart_t                                            i_restart,
    input  fetch_req_t                                          i_fetch_req,
    output logic                                                o_fetch_ready,
    input  logic         [  IC_TAG_BANKS-1:0]                   i_tag_busy,
    output logic         [      IC_BANKS-1:0]                   o_rd_en,
    output logic         [      IC_BANKS-1:0][    IC_ROW_W-1:0] o_rd_row,
    output logic         [  IC_TAG_BANKS-1:0]                   o_queue_tag_en,
    output logic         [  IC_TAG_BANKS-1:0]                   o_fetch_tag_en,
    output logic         [  IC_TAG_BANKS-1:0][    IC_ROW_W-1:0] o_fetch_tag_row,
    output logic                                                o_f1_valid,
    output logic         [IC_PAIR_HALVES-1:0]                   o_f1_read,
    output pc_t          [               1:0]                   o_f1_start,
    input  logic         [               1:0]                   i_tlb_fault,
    input  logic         [               1:0]                   i_tlb_hit,
    input  fault_e       [               1:0]                   i_tlb_cause,
    input  logic         [IC_PAIR_HALVES-1:0]                   i_hit,
    input  logic         [IC_PAIR_HALVES-1:0][IC_HALF_BITS-1:0] i_half_data,
    input  fill_resp_t   [IC_PAIR_HALVES-1:0]                   i_fill_resp,
    input  fill_done_t                                          i_fill_fwd,
    input  logic         [  IC_LINE_BITS-1:0]                   i_fill_fwd_line,
    input  fill_done_t                                          i_fill_done,
    output tlb_miss_t                                           o_tlb_miss,
    input  logic                                                i_tlb_miss_ready,
    output fetch_block_t [               1:0]                   o_block,
    output ftq_idx_t     [               1:0]                   o_next_ftq,
    input  logic                                                i_block_ready,
    output logic                                                o_ev_miss,
    output logic                                                o_ev_conflict
);

  localparam int HALVES = IC_PAIR_HALVES;

  // Queue entries
  logic [IC_ENTRIES-1:0] ent_valid_r;
  logic [IC_ENTRIES-1:0] ent_valid_nxt;
  block_ctl_t [IC_ENTRIES-1:0][1:0] blk_r;
  block_ctl_t [IC_ENTRIES-1:0][1:0] blk_nxt;
  logic [IC_ENTRIES-1:0][1:0][1:0][IC_HALF_BITS-1:0] data_r;
  logic [IC_ENTRIES-1:0][1:0][1:0] data_we_read;
  logic [IC_ENTRIES-1:0][1:0][1:0] data_we_fill;
  logic [IC_ENTRIES-1:0] clear_r;
  logic [IC_ENTRY_W-1:0] head_r;
  logic [IC_ENTRY_W-1:0] head_nxt;
  logic [IC_ENTRY_W:0] count_r;
  logic [IC_ENTRY_W:0] count_nxt;

  // F0
  logic restart_go;
  logic fetch_take;
  logic fetch_go;
  logic [IC_ENTRIES-1:0] ent_pend;
  logic pend_any;
  logic [IC_ENTRY_W-1:0] pend_id;
  logic [IC_ENTRY_W-1:0] tail;
  logic [IC_ENTRY_W-1:0] new_id;
  logic head_ready;
  logic leaving;
  logic room;
  logic queue_go;
  logic grp_new;
  logic grp_valid;
  logic [IC_ENTRY_W-1:0] grp_id;
  pc_t [1:0] new_start;
  logic [1:0] new_bvalid;
  ftq_idx_t [1:0] new_ftq;
  ftq_idx_t fetch_first;
  pc_t [1:0] queue_start;
  logic [HALVES-1:0] queue_cand;
  logic [HALVES-1:0][IC_HADDR_W-1:0] queue_addr;
  logic [HALVES-1:0] queue_grant;
  logic [HALVES-1:0] restart_cand;
  logic [HALVES-1:0][IC_HADDR_W-1:0] restart_addr;
  logic [HALVES-1:0] restart_grant;
  logic [HALVES-1:0] cand;
  logic [HALVES-1:0][IC_HADDR_W-1:0] cand_addr;
  logic [HALVES-1:0] grant;
  logic [IC_BANKS-1:0] queue_rd_en;
  logic [IC_BANKS-1:0][IC_ROW_W-1:0] queue_rd_row;
  logic [IC_TAG_BANKS-1:0] queue_tag_en;
  logic [IC_TAG_BANKS-1:0][IC_ROW_W-1:0] queue_tag_row;
  logic [IC_BANKS-1:0] restart_rd_en;
  logic [IC_TAG_BANKS-1:0] restart_tag_en;

  // F1
  logic f1_valid_r;
  logic [IC_ENTRY_W-1:0] f1_id_r;
  logic [HALVES-1:0] f1_read_r;
  pc_t [1:0] f1_start_r;

  // ITLB miss and events
  logic tlb_wait_any;
  logic [IC_ENTRY_W-1:0] tlb_wait_id;
  logic tlb_wait_blk;
  logic tlb_ack;
  logic [1:0] ev_new;
  logic [IC_EV_W-1:0] ev_count_r;
  logic [IC_EV_W-1:0] ev_base;
  logic ev_conflict_r;

  function automatic logic has_second(logic [PAGE_OFF_W-1:1] offset);
    return (offset[4:1] != 4'd0) && (offset[PAGE_OFF_W-1:5] != 7'h7f);
  endfunction

  function automatic logic [SLOT_CNT_W-1:0] block_slots(logic [PAGE_OFF_W-1:1] offset);
    if (offset[PAGE_OFF_W-1:5] == 7'h7f) return SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(offset[4:1]);
    return SLOT_CNT_W'(SLOTS);
  endfunction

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
  assign fetch_take    = !pend_any && room && i_fetch_req.valid;
  assign fetch_go      = !i_flush && fetch_take;
  assign o_fetch_ready = !i_flush && !pend_any && room;
  assign queue_go      = !i_flush && (pend_any || fetch_take);

  // F0 group: a restart, the oldest entry with pending reads, or a new pair
  assign grp_new       = restart_go || fetch_go;
  assign grp_valid     = grp_new || (!i_flush && pend_any);
  assign new_id        = i_flush ? '0 : tail;
  assign grp_id        = grp_new ? new_id : pend_id;

  assign new_start[0]  = restart_go ? i_restart.pc : i_fetch_req.start[0];
  assign new_start[1]  = i_fetch_req.start[1];
  assign new_bvalid    = restart_go ? 2'b01 : i_fetch_req.blk_valid;
  assign fetch_first   = '{entry: i_fetch_req.entry, pos: i_fetch_req.first_pos};
  assign new_ftq[0]    = restart_go ? i_restart.ftq : fetch_first;
  assign new_ftq[1]    = '{entry: i_fetch_req.entry, pos: 1'b1};

  // The redirect and restart inputs arrive late, and the FTQ's fetch valid
  // carries the redirect, so the grants and RAM addresses are worked out for
  // the queued group and for the restart apart, without either valid, and the
  // valids only pick and gate them at the end.
  for (genvar k = 0; k < 2; k++) begin : g_grp
    assign queue_start[k] = pend_any ? blk_r[pend_id][k].start : i_fetch_req.start[k];
    for (genvar j = 0; j < 2; j++) begin : g_half
      assign queue_addr[2*k+j] = half_addr(queue_start[k][PC_W-1:5], 1'(j));
      assign queue_cand[2*k+j] = pend_any ? (blk_r[pend_id][k].state[j] == HL_PEND) :
          i_fetch_req.blk_valid[k] && ((j == 0) || has_second(
          i_fetch_req.start[k][PAGE_OFF_W-1:1]
      ));

      assign restart_addr[2*k+j] = half_addr(i_restart.pc[PC_W-1:5], 1'(j));
      assign restart_cand[2*k+j] = (k == 0) && ((j == 0) || has_second(
          i_restart.pc[PAGE_OFF_W-1:1]
      ));
    end
  end

  // Bank grants of the queued group in age order. Identical half-lines share
  // one read, and a later half-line that needs a taken bank for another row
  // waits a cycle. A line's two data banks sit under the tag bank of its set,
  // so a busy tag bank also keeps reads off those data banks.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      logic [2:0] bank;
      logic [1:0] tbank;
      bank           = queue_addr[h][2:0];
      tbank          = queue_addr[h][2:1];
      queue_grant[h] = queue_cand[h] && !i_tag_busy[tbank];
      for (int g = 0; g < h; g++) begin
        if (queue_grant[g] && (queue_addr[g][2:0] == bank) && (queue_addr[g] != queue_addr[h])) begin
          queue_grant[h] = 1'b0;
        end
        if (queue_grant[g] && (queue_addr[g][2:1] == tbank) &&
            (queue_addr[g][8:1] != queue_addr[h][8:1])) begin
          queue_grant[h] = 1'b0;
        end
      end
    end
  end

  // The two half-lines of a restart lie in different data banks and either
  // share their line or sit in neighbouring sets, so only a busy tag bank
  // holds them back.
  for (genvar h = 0; h < HALVES; h++) begin : g_restart_grant
    assign restart_grant[h] = restart_cand[h] && !i_tag_busy[restart_addr[h][2:1]];
  end

  // Final group
  assign cand_addr = restart_go ? restart_addr : queue_addr;
  assign cand      = restart_go ? restart_cand : queue_cand & {HALVES{queue_go}};
  assign grant     = restart_go ? restart_grant : queue_grant & {HALVES{queue_go}};

  // RAM addresses. The tag bank is read at the row of its data banks, which
  // also brings the data parity of the half-lines read.
  always_comb begin
    queue_rd_en    = '0;
    queue_rd_row   = '0;
    queue_tag_en   = '0;
    queue_tag_row  = '0;
    restart_rd_en  = '0;
    restart_tag_en = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (queue_grant[h]) begin
        queue_rd_en[queue_addr[h][2:0]]   = 1'b1;
        queue_rd_row[queue_addr[h][2:0]]  = queue_addr[h][8:3];
        queue_tag_en[queue_addr[h][2:1]]  = 1'b1;
        queue_tag_row[queue_addr[h][2:1]] = queue_addr[h][8:3];
      end
      if (restart_grant[h]) begin
        restart_rd_en[restart_addr[h][2:0]]  = 1'b1;
        restart_tag_en[restart_addr[h][2:1]] = 1'b1;
      end
    end

    o_rd_en         = restart_go ? restart_rd_en : queue_rd_en & {IC_BANKS{queue_go}};
    o_rd_row        = queue_rd_row;
    o_fetch_tag_en  = restart_go ? restart_tag_en : queue_tag_en & {IC_TAG_BANKS{queue_go}};
    o_fetch_tag_row = queue_tag_row;
    for (int h = 0; h < HALVES; h++) begin
      if (restart_go && restart_cand[h]) begin
        o_rd_row[restart_addr[h][2:0]]        = restart_addr[h][8:3];
        o_fetch_tag_row[restart_addr[h][2:1]] = restart_addr[h][8:3];
      end
    end
  end

  // The probe gives way to the banks of the pair the FTQ offers whether or
  // not the offer is valid, to keep the redirect off the probe. A probe can
  // so wait while the FTQ has no pair to send.
  assign o_queue_tag_en = queue_tag_en & {IC_TAG_BANKS{pend_any || room}};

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

  // The F1 start addresses are held apart from the entries, because the ITLB
  // lookup leaves the unit early in the cycle and cannot wait for the select
  // on f1_id_r. Each register takes what blk_r[f1_id_r] will hold.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (!i_rst_n) f1_start_r[k] <= blk_nxt[0][k].start;
      else if (grp_new) f1_start_r[k] <= new_start[k];
      else f1_start_r[k] <= blk_r[pend_id][k].start;
    end
  end

  assign o_f1_valid = f1_valid_r;
  assign o_f1_read  = f1_read_r;
  assign o_f1_start = f1_start_r;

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
          valid: !i_flush && tlb_wait_any,
          vpn: blk_r[tlb_wait_id][tlb_wait_blk].start[PC_W-2:PAGE_OFF_W]
      };
  assign tlb_ack = o_tlb_miss.valid && i_tlb_miss_ready;

  // Queue update
  always_comb begin
    ent_valid_nxt = ent_valid_r;
    blk_nxt       = blk_r;
    head_nxt      = head_r;
    count_nxt     = count_r;
    data_we_read  = '0;
    data_we_fill  = '0;
    ev_new        = '0;

    if (i_flush) begin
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
            if (i_fill_fwd.valid && (blk_r[e][k].fill[j] == i_fill_fwd.id) &&
                (blk_r[e][k].state[j] == HL_FILL)) begin
              blk_nxt[e][k].state[j] = i_fill_fwd.dropped ? HL_PEND : HL_DONE;
              blk_nxt[e][k].err[j]   = i_fill_fwd.err;
              data_we_fill[e][k][j]  = !i_fill_fwd.dropped;
            end
            if (i_fill_done.valid && (blk_r[e][k].fill[j] == i_fill_done.id) &&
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
            if (i_tlb_fault[h/2]) begin
              blk_nxt[f1_id_r][h/2].state[h%2] = HL_DONE;
              blk_nxt[f1_id_r][h/2].fault      = i_tlb_cause[h/2];
            end else if (!i_tlb_hit[h/2]) begin
              blk_nxt[f1_id_r][h/2].state[h%2] = HL_TLB;
            end else if (i_hit[h]) begin
              blk_nxt[f1_id_r][h/2].state[h%2] = HL_DONE;
              data_we_read[f1_id_r][h/2][h%2]  = 1'b1;
            end else begin
              blk_nxt[f1_id_r][h/2].fill[h%2] = i_fill_resp[h].id;
              case (i_fill_resp[h].kind)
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

  // A new entry's half-lines are cleared in the cycle after it is taken, below any read or fill,
  // so a half-line that is never read, faults in the ITLB or comes from a fill with an AXI error
  // reaches align as zeros. The clear waits a cycle to keep the late take off the data enables.
  // The first read of the entry lands in that cycle at the earliest and wins, and the entry
  // cannot leave before the next one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= '0;
    end else begin
      for (int e = 0; e < IC_ENTRIES; e++) clear_r[e] <= grp_new && (new_id == IC_ENTRY_W'(e));
    end
  end

  // Block fields are only read under ent_valid_r
  always_ff @(posedge i_clk) begin
    blk_r <= blk_nxt;
    for (int e = 0; e < IC_ENTRIES; e++) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < 2; j++) begin
          if (data_we_read[e][k][j]) begin
            data_r[e][k][j] <= i_half_data[2*k+j];
          end else if (data_we_fill[e][k][j] && i_fill_fwd.err) begin
            data_r[e][k][j] <= '0;
          end else if (data_we_fill[e][k][j]) begin
            data_r[e][k][j] <= (blk_r[e][k].start[5] ^ 1'(j)) ?
                i_fill_fwd_line[IC_LINE_BITS-1:IC_HALF_BITS] : i_fill_fwd_line[IC_HALF_BITS-1:0];
          end else if (clear_r[e]) begin
            data_r[e][k][j] <= '0;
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

  // FTQ indices of the entry behind the head, which align reads for once the head leaves. An
  // entry allocated in this cycle cannot be ready in the next, so the stale fields it replaces
  // are never used.
  for (genvar k = 0; k < 2; k++) begin : g_next
    assign o_next_ftq[k] = blk_r[head_r+1'b1][k].ftq;
  end

  // Miss events, one pulse per block that starts or joins a fill. The new
  // events come at the end of the F1 miss path, so they only select among
  // counts formed ahead of them.
  assign ev_base = ev_count_r - IC_EV_W'(ev_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_count_r <= '0;
    end else if (&ev_new) begin
      ev_count_r <= ev_base + IC_EV_W'(2);
    end else if (|ev_new) begin
      ev_count_r <= ev_base + IC_EV_W'(1);
    end else begin
      ev_count_r <= ev_base;
    end
  end

  assign o_ev_miss = (ev_count_r != '0);

  // Bank conflict: a half-line of the F0 group waits for its bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_conflict_r <= 1'b0;
    end else begin
      ev_conflict_r <= grp_valid && |(cand & ~grant);
    end
  end

  assign o_ev_conflict = ev_conflict_r;

  logic unused_fields;
  assign unused_fields = ^{i_restart.bad_pc, i_restart.bad_cause, i_fill_fwd.set, i_fill_fwd.ppn,
                           i_fill_done.err, i_fill_done.dropped, i_fill_done.set,
                           i_fill_done.ppn};

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  for (genvar g = 0; g < HALVES; g++) begin : g_grant_check
    for (genvar h = g + 1; h < HALVES; h++) begin : g_pair
      a_one_row_per_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
          grant[g] && grant[h] && (cand_addr[g][2:0] == cand_addr[h][2:0]) |->
          cand_addr[g] == cand_addr[h])
      else $error("lk_icache_queue: two rows read from one bank");

      a_one_row_per_tag_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
          grant[g] && grant[h] && (cand_addr[g][2:1] == cand_addr[h][2:1]) |->
          cand_addr[g][8:1] == cand_addr[h][8:1])
      else $error("lk_icache_queue: two rows read from one tag bank");
    end
  end

  a_tag_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) !(|(o_fetch_tag_en & i_tag_busy)))
  else $error("lk_icache_queue: tag bank read while the install uses it");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      count_r <= (IC_ENTRY_W + 1)'(IC_ENTRIES) &&
      $countones(
      ent_valid_r
  ) == int'(count_r))
  else $error("lk_icache_queue: fetch queue count out of step");

  a_fetch_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_fetch_req.valid && o_fetch_ready |-> grp_new)
  else $error("lk_icache_queue: fetch pair accepted without an entry");

  for (genvar k = 0; k < 2; k++) begin : g_out_check
    a_half_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_block[k].valid |-> !$isunknown(
        o_block[k].half
    ))
    else $error("lk_icache_queue: block %0d leaves with unknown halfwords", k);
  end

  a_ev_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      ev_count_r < IC_EV_W'((1 << IC_EV_W) - 2))
  else $error("lk_icache_queue: miss event counter overflow");

  for (genvar e = 0; e < IC_ENTRIES; e++) begin : g_entry_check
    for (genvar k = 0; k < 2; k++) begin : g_blk
      for (genvar j = 0; j < 2; j++) begin : g_half
        a_no_wait_on_dropped :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
            ent_valid_r[e] && blk_r[e][k].state[j] == HL_FILL && i_fill_fwd.valid &&
            i_fill_fwd.id == blk_r[e][k].fill[j] |-> !i_fill_fwd.dropped)
        else $error("lk_icache_queue: half-line waited on a dropped fill");
      end
    end
  end
`endif

endmodule
