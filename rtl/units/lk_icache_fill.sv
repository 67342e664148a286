// Instruction cache fill buffers and AXI4 read refill. Each of the eight
// buffers owns the AXI ID equal to its index and holds one physical line from
// allocation until its install. A full buffer goes through a two-cycle install
// (tag row read and hand-over of the line to the waiting half-lines, then
// write of data, tags and valid). Misses are matched by physical line, so a line
// never sits in two buffers.
module lk_icache_fill
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_fence,
    input  logic                          i_alloc_enable,
    input  fill_req_t  [IC_FILL_REQS-1:0] i_req,
    output fill_resp_t [IC_FILL_REQS-1:0] o_resp,
    output logic       [IC_FILL_REQS-1:0] o_alloc,
    output logic                          o_tag_read,
    output logic       [    IC_SET_W-1:0] o_tag_read_set,
    output fill_done_t                    o_fwd,
    output logic       [IC_LINE_BITS-1:0] o_fwd_line,
    output fill_done_t                    o_done,
    output logic       [IC_LINE_BITS-1:0] o_done_line,
    output logic                          o_axi_arvalid,
    input  logic                          i_axi_arready,
    output axi_ar_t                       o_axi_ar,
    input  logic                          i_axi_rvalid,
    output logic                          o_axi_rready,
    input  axi_r_t                        i_axi_r
);

  localparam int BUFS = IC_FILL_BUFS;
  localparam int BEAT_W = $clog2(AXI_BEATS);

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_ADDR,
    BUF_DATA,
    BUF_FULL,
    BUF_INST
  } buf_state_e;

  buf_state_e [        BUFS-1:0]                   state_r;
  logic       [        BUFS-1:0][  IC_PLINE_W-1:0] pline_r;
  logic       [        BUFS-1:0][             1:0] set_hi_r;
  logic       [        BUFS-1:0]                   dropped_r;
  logic       [        BUFS-1:0]                   err_r;
  logic       [        BUFS-1:0][      BEAT_W-1:0] beat_r;
  logic       [        BUFS-1:0][IC_LINE_BITS-1:0] data_r;

  logic                                            ar_lock_r;
  logic       [   IC_FILL_W-1:0]                   ar_lock_id_r;
  logic       [   IC_FILL_W-1:0]                   ar_id;
  logic                                            i0_valid_r;
  logic       [   IC_FILL_W-1:0]                   i0_id_r;
  logic                                            i1_valid_r;
  logic       [   IC_FILL_W-1:0]                   i1_id_r;

  logic       [        BUFS-1:0]                   live;
  logic       [        BUFS-1:0]                   closing;
  logic       [IC_FILL_REQS-1:0][        BUFS-1:0] match;
  logic       [IC_FILL_REQS-1:0][IC_FILL_REQS-1:0] earlier;
  logic       [IC_FILL_REQS-1:0][   IC_FILL_W-1:0] alloc_id;
  logic       [IC_FILL_REQS-1:0][   IC_FILL_W-1:0] free_id;
  logic       [IC_FILL_REQS-1:0]                   free_ok;
  logic       [        BUFS-1:0]                   alloc_hit;
  logic       [        BUFS-1:0][IC_FILL_REQS-1:0] alloc_by;

  logic       [        BUFS-1:0]                   ar_cand;
  logic                                            ar_fire;
  logic       [        BUFS-1:0]                   last_beat;
  logic                                            r_fire;
  logic       [        BUFS-1:0]                   full_cand;
  logic                                            inst_pick;
  logic       [   IC_FILL_W-1:0]                   inst_pick_id;

  function automatic logic [IC_FILL_W-1:0] first_one(logic [BUFS-1:0] vec);
    logic [IC_FILL_W-1:0] id;
    id = '0;
    for (int b = BUFS - 1; b >= 0; b--) begin
      if (vec[b]) id = IC_FILL_W'(b);
    end
    return id;
  endfunction

  for (genvar b = 0; b < BUFS; b++) begin : g_live
    assign live[b] = (state_r[b] != BUF_FREE);
    assign closing[b] = (i0_valid_r && (i0_id_r == IC_FILL_W'(b))) ||
                        (i1_valid_r && (i1_id_r == IC_FILL_W'(b)));
  end

  // Match against live buffers
  for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_match
    for (genvar b = 0; b < BUFS; b++) begin : g_buf
      assign match[r][b] = live[b] && (pline_r[b] == i_req[r].pline);
    end
  end

  // Free buffers in index order, one per allocating requester
  always_comb begin
    logic [BUFS-1:0] pool;
    pool = ~live;
    for (int k = 0; k < IC_FILL_REQS; k++) begin
      free_ok[k] = |pool;
      free_id[k] = first_one(pool);
      pool[free_id[k]] = 1'b0;
    end
  end

  // Allocation, earlier requesters first. A requester that repeats the line
  // of an earlier one never allocates and follows the earlier one instead.
  // The enable, low on a redirect, is applied last because it comes late.
  always_comb begin
    logic [          IC_FILL_REQS-1:0]                need;
    logic [          IC_FILL_REQS-1:0]                granted;
    logic [          IC_FILL_REQS-1:0][IC_FILL_W-1:0] id;
    logic [$clog2(IC_FILL_REQS+1)-1:0]                rank;
    rank = '0;
    for (int r = 0; r < IC_FILL_REQS; r++) begin
      need[r]    = i_req[r].valid && !(|match[r]) && !(|earlier[r]);
      granted[r] = need[r] && free_ok[rank];
      id[r]      = free_id[rank];
      rank       = rank + $bits(rank)'(need[r]);
    end
    o_alloc  = granted & {IC_FILL_REQS{i_alloc_enable}};
    alloc_id = id;
  end

  for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_earlier
    for (genvar q = 0; q < IC_FILL_REQS; q++) begin : g_req
      if (q < r) begin : g_older
        assign earlier[r][q] = i_req[q].valid && (i_req[q].pline == i_req[r].pline);
      end else begin : g_younger
        assign earlier[r][q] = 1'b0;
      end
    end
  end

  // Outcome of each requester
  always_comb begin
    for (int r = 0; r < IC_FILL_REQS; r++) begin
      logic                 first_ok;
      logic [IC_FILL_W-1:0] first_id;
      logic [          1:0] first_set_hi;
      logic [IC_FILL_W-1:0] match_id;

      first_ok     = 1'b0;
      first_id     = '0;
      first_set_hi = '0;
      for (int q = IC_FILL_REQS - 1; q >= 0; q--) begin
        if (earlier[r][q]) begin
          first_ok     = o_alloc[q];
          first_id     = alloc_id[q];
          first_set_hi = i_req[q].set_hi;
        end
      end
      match_id  = first_one(match[r]);

      o_resp[r] = '{kind: FR_RETRY, id: '0};
      if (|match[r]) begin
        o_resp[r].id = match_id;
        if (closing[match_id]) begin
          o_resp[r].kind = FR_RETRY;
        end else if (!dropped_r[match_id] && (set_hi_r[match_id] == i_req[r].set_hi)) begin
          o_resp[r].kind = FR_FILL;
        end else begin
          o_resp[r].kind = FR_HOLD;
        end
      end else if (|earlier[r]) begin
        o_resp[r].id = first_id;
        if (!first_ok) begin
          o_resp[r].kind = FR_RETRY;
        end else if (first_set_hi == i_req[r].set_hi) begin
          o_resp[r].kind = FR_FILL;
        end else begin
          o_resp[r].kind = FR_HOLD;
        end
      end else if (o_alloc[r]) begin
        o_resp[r] = '{kind: FR_FILL, id: alloc_id[r]};
      end
    end
  end

  for (genvar b = 0; b < BUFS; b++) begin : g_alloc
    for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_req
      assign alloc_by[b][r] = o_alloc[r] && (alloc_id[r] == IC_FILL_W'(b));
    end
    assign alloc_hit[b] = |alloc_by[b];
  end

  // Address channel. A buffer offered and not taken stays on the channel.
  for (genvar b = 0; b < BUFS; b++) begin : g_ar_cand
    assign ar_cand[b] = (state_r[b] == BUF_ADDR);
  end

  assign ar_id = ar_lock_r ? ar_lock_id_r : first_one(ar_cand);
  assign o_axi_arvalid = |ar_cand;
  assign ar_fire = o_axi_arvalid && i_axi_arready;
  assign o_axi_ar = '{
          id: ar_id,
          addr: {pline_r[ar_id], LINE_OFF_W'(0)},
          len: 8'(AXI_BEATS - 1),
          size: 3'($clog2(AXI_DATA_W / 8)),
          burst: 2'b01
      };

  // Read data channel, always accepted. lk_icache closes both channels while
  // the unit is in reset.
  assign o_axi_rready = 1'b1;
  assign r_fire = i_axi_rvalid;

  // Install engine, started by the last beat itself
  for (genvar b = 0; b < BUFS; b++) begin : g_full
    assign last_beat[b] = r_fire && (i_axi_r.id == IC_FILL_W'(b)) && (state_r[b] == BUF_DATA) &&
                          i_axi_r.last;
    assign full_cand[b] = (state_r[b] == BUF_FULL) || last_beat[b];
  end

  assign inst_pick = !i0_valid_r && |full_cand;
  assign inst_pick_id = first_one(full_cand);

  assign o_tag_read = i0_valid_r && !err_r[i0_id_r] && !dropped_r[i0_id_r];
  assign o_tag_read_set = {set_hi_r[i0_id_r], pline_r[i0_id_r][LINE_OFF_W-1:0]};

  assign o_fwd = '{
          valid: i0_valid_r,
          id: i0_id_r,
          err: err_r[i0_id_r],
          dropped: dropped_r[i0_id_r],
          set: o_tag_read_set,
          ppn: pline_r[i0_id_r][IC_PLINE_W-1:LINE_OFF_W]
      };
  assign o_fwd_line = data_r[i0_id_r];

  assign o_done = '{
          valid: i1_valid_r,
          id: i1_id_r,
          err: err_r[i1_id_r],
          dropped: dropped_r[i1_id_r],
          set: {set_hi_r[i1_id_r], pline_r[i1_id_r][LINE_OFF_W-1:0]},
          ppn: pline_r[i1_id_r][IC_PLINE_W-1:LINE_OFF_W]
      };
  assign o_done_line = data_r[i1_id_r];

  // Buffer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= {BUFS{BUF_FREE}};
      dropped_r    <= '0;
      err_r        <= '0;
      beat_r       <= '0;
      ar_lock_r    <= 1'b0;
      ar_lock_id_r <= '0;
      i0_valid_r   <= 1'b0;
      i0_id_r      <= '0;
      i1_valid_r   <= 1'b0;
      i1_id_r      <= '0;
    end else begin
      for (int b = 0; b < BUFS; b++) begin
        case (state_r[b])
          BUF_FREE: begin
            if (alloc_hit[b]) begin
              state_r[b]   <= BUF_ADDR;
              dropped_r[b] <= 1'b0;
              err_r[b]     <= 1'b0;
              beat_r[b]    <= '0;
            end
          end
          BUF_ADDR: begin
            if (ar_fire && (ar_id == IC_FILL_W'(b))) state_r[b] <= BUF_DATA;
          end
          BUF_DATA: begin
            if (r_fire && (i_axi_r.id == IC_FILL_W'(b))) begin
              beat_r[b] <= beat_r[b] + 1'b1;
              if (i_axi_r.resp != 2'b00) err_r[b] <= 1'b1;
              if (last_beat[b]) begin
                state_r[b] <= (inst_pick && (inst_pick_id == IC_FILL_W'(b))) ? BUF_INST : BUF_FULL;
              end
            end
          end
          BUF_FULL: begin
            if (inst_pick && (inst_pick_id == IC_FILL_W'(b))) state_r[b] <= BUF_INST;
          end
          BUF_INST: begin
            if (closing[b]) state_r[b] <= BUF_FREE;
          end
          default: state_r[b] <= BUF_FREE;
        endcase

        // A fence.i drops every live buffer, also one taking its last beat now
        if (i_fence && live[b]) dropped_r[b] <= 1'b1;
      end

      ar_lock_r    <= o_axi_arvalid && !i_axi_arready;
      ar_lock_id_r <= ar_id;

      i0_valid_r <= inst_pick;
      i0_id_r    <= inst_pick_id;
      i1_valid_r <= i0_valid_r;
      i1_id_r    <= i0_id_r;
    end
  end

  // Line address and data
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUFS; b++) begin
      for (int r = 0; r < IC_FILL_REQS; r++) begin
        if ((state_r[b] == BUF_FREE) && alloc_by[b][r]) begin
          pline_r[b]  <= i_req[r].pline;
          set_hi_r[b] <= i_req[r].set_hi;
        end
      end
      if ((state_r[b] == BUF_DATA) && r_fire && (i_axi_r.id == IC_FILL_W'(b))) begin
        data_r[b][beat_r[b]*AXI_DATA_W+:AXI_DATA_W] <= i_axi_r.data;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  // The antecedent is judged only out of reset. Reset reaches this module through a register
  // that changes at the clock edge, so after a one-cycle reset the attempt that starts in the
  // reset cycle would otherwise be armed, and it would meet the reset state one cycle later.
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_ar
  ))
  else $error("lk_icache_fill: AR changed while waiting for arready");

  a_r_live_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_rst_n && i_axi_rvalid |-> state_r[i_axi_r.id] == BUF_DATA)
  else $error("lk_icache_fill: R beat for ID %0d with no refill in flight", i_axi_r.id);

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_rst_n && i_axi_rvalid && (state_r[i_axi_r.id] == BUF_DATA) |->
      i_axi_r.last == (beat_r[i_axi_r.id] == BEAT_W'(AXI_BEATS - 1)))
  else $error("lk_icache_fill: rlast out of place for ID %0d", i_axi_r.id);

  for (genvar b = 0; b < BUFS; b++) begin : g_check
    a_one_alloc_per_buf :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $onehot0(alloc_by[b]))
    else $error("lk_icache_fill: buffer %0d given to two requesters", b);

    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) alloc_hit[b] |-> !live[b])
    else $error("lk_icache_fill: buffer %0d allocated while live", b);

    for (genvar c = b + 1; c < BUFS; c++) begin : g_pair
      a_one_line_per_buf :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
          live[b] && live[c] |-> pline_r[b] != pline_r[c])
      else $error("lk_icache_fill: buffers %0d and %0d hold one line", b, c);
    end
  end
`endif

endmodule
