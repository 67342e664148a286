// F1 of the instruction cache: translation, tag compare and way select for the
// half-lines read in F0, and the tag compare of a probe. Every valid way read
// is checked for tag and data parity and for a second way with the same tag.
// The parity bits come from the tag row read with the data, so the check
// needs no translation and only masks the result of the tag compare.
module lk_icache_check
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  logic                                                                 i_flush,
    input  logic                                                                 i_f1_valid,
    input  logic        [IC_PAIR_HALVES-1:0]                                     i_f1_read,
    input  pc_t         [               1:0]                                     i_f1_start,
    input  logic                                                                 i_pf1_valid,
    input  line_t                                                                i_pf1_line,
    output tlb_lookup_t [    ITLB_PORTS-1:0]                                     o_tlb_lookup,
    input  tlb_result_t [    ITLB_PORTS-1:0]                                     i_tlb_result,
    input  logic        [      IC_BANKS-1:0][     IC_WAYS-1:0][IC_HALF_BITS-1:0] i_ram_data,
    input  logic        [  IC_TAG_BANKS-1:0][IC_TAG_RAM_W-1:0]                   i_ram_tags,
    output logic        [  IC_FILL_REQS-1:0][    IC_SET_W-1:0]                   o_meta_set,
    input  logic        [  IC_FILL_REQS-1:0][     IC_WAYS-1:0]                   i_meta_valid,
    output logic        [               1:0]                                     o_tlb_fault,
    output logic        [               1:0]                                     o_tlb_hit,
    output fault_e      [               1:0]                                     o_tlb_cause,
    output logic        [IC_PAIR_HALVES-1:0]                                     o_hit,
    output logic        [IC_PAIR_HALVES-1:0][IC_HALF_BITS-1:0]                   o_half_data,
    output way_touch_t  [IC_PAIR_HALVES-1:0]                                     o_touch,
    output fill_req_t   [  IC_FILL_REQS-1:0]                                     o_fill_req,
    output way_inval_t  [  IC_FILL_REQS-1:0]                                     o_inval,
    output logic                                                                 o_ev_parity
);

  localparam int HALVES = IC_PAIR_HALVES;

  // Tag compare
  logic [HALVES-1:0][IC_HADDR_W-1:0] f1_addr;
  logic [IC_FILL_REQS-1:0][IC_SET_W-1:0] meta_set;
  logic [HALVES-1:0][IC_WAYS-1:0] way_hit;
  logic [HALVES-1:0] hit;
  logic [HALVES-1:0][IC_WAY_W-1:0] hit_way;
  logic [IC_BANKS-1:0][IC_WAY_W-1:0] bank_way;
  logic [IC_BANKS-1:0][IC_HALF_BITS-1:0] bank_data;
  logic [1:0] tlb_hit;
  logic [IC_WAYS-1:0] probe_way_hit;
  logic probe_ok;

  // Parity and multiple hits
  logic [IC_BANKS-1:0][IC_WAYS-1:0] data_bad;
  logic [IC_TAG_BANKS-1:0][IC_WAYS-1:0] tag_bad;
  logic [IC_TAG_BANKS-1:0][IC_WAYS-1:0][IC_WAYS-1:0] same_tag;
  logic [IC_FILL_REQS-1:0] req_read;
  logic [IC_FILL_REQS-1:0][1:0] req_tag_bank;
  logic [IC_FILL_REQS-1:0][IC_WAYS-1:0] way_bad;
  logic [HALVES-1:0][IC_WAYS-1:0] way_kill;

  // Translation
  for (genvar k = 0; k < 2; k++) begin : g_tlb
    assign o_tlb_lookup[k] = '{
            valid: i_f1_valid && |i_f1_read[2*k+:2],
            va_hi: i_f1_start[k][PC_W-1],
            vpn: i_f1_start[k][PC_W-2:PAGE_OFF_W]
        };
    assign o_tlb_fault[k] = (i_tlb_result[k].fault != FAULT_NONE);
    assign o_tlb_cause[k] = i_tlb_result[k].fault;
    assign tlb_hit[k] = i_tlb_result[k].hit && !o_tlb_fault[k];
  end

  assign o_tlb_hit = tlb_hit;
  assign o_tlb_lookup[2] = '{
          valid: i_pf1_valid,
          va_hi: i_pf1_line[LINE_W-1],
          vpn: i_pf1_line[LINE_W-2:PAGE_OFF_W-LINE_OFF_W]
      };

  // Tag compare for every half-line read in the previous cycle
  for (genvar h = 0; h < HALVES; h++) begin : g_f1
    logic [IC_TAG_ROW_W-1:0] tags;
    logic [       PPN_W-1:0] ppn;

    assign f1_addr[h] = half_addr(i_f1_start[h/2][PC_W-1:5], 1'(h % 2));
    assign meta_set[h] = f1_addr[h][8:1];
    assign tags = i_ram_tags[f1_addr[h][2:1]][IC_TAG_ROW_W-1:0];
    assign ppn = i_tlb_result[h/2].ppn;

    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      assign way_hit[h][w] = i_meta_valid[h][w] && !way_kill[h][w] &&
          (tags[w*IC_TAG_W+:IC_TAG_W] == ppn);
    end

    assign hit[h] = |way_hit[h];
    assign hit_way[h] = way_hit[h][1] ? 2'd1 : way_hit[h][2] ? 2'd2 : way_hit[h][3] ? 2'd3 : 2'd0;
    assign o_touch[h] = '{
            valid: i_f1_valid && i_f1_read[h] && tlb_hit[h/2] && hit[h] && !i_flush,
            set: f1_addr[h][8:1],
            way: hit_way[h]
        };
    assign o_fill_req[h] = '{
            valid: i_f1_valid && i_f1_read[h] && tlb_hit[h/2] && !hit[h],
            pline: {ppn, f1_addr[h][6:1]},
            set_hi: f1_addr[h][8:7]
        };
  end

  assign o_meta_set = meta_set;
  assign o_hit      = hit;

  // Way select per bank, from the first half-line that read it. Half-lines
  // sharing a bank read share the page too, so they hit the same way.
  always_comb begin
    for (int b = 0; b < IC_BANKS; b++) begin
      bank_way[b] = '0;
      for (int h = HALVES - 1; h >= 0; h--) begin
        if (i_f1_read[h] && (f1_addr[h][2:0] == 3'(b))) bank_way[b] = hit_way[h];
      end
      bank_data[b] = i_ram_data[b][bank_way[b]];
    end
    for (int h = 0; h < HALVES; h++) begin
      o_half_data[h] = bank_data[f1_addr[h][2:0]];
    end
  end

  // Probe
  assign meta_set[IC_PROBE_REQ] = i_pf1_line[IC_SET_W-1:0];
  assign probe_ok = i_tlb_result[2].hit && (i_tlb_result[2].fault == FAULT_NONE);

  for (genvar w = 0; w < IC_WAYS; w++) begin : g_probe_way
    assign probe_way_hit[w] = i_meta_valid[IC_PROBE_REQ][w] && !way_bad[IC_PROBE_REQ][w] &&
        (i_ram_tags[i_pf1_line[1:0]][w*IC_TAG_W+:IC_TAG_W] == i_tlb_result[2].ppn);
  end

  assign o_fill_req[IC_PROBE_REQ] = '{
          valid: i_pf1_valid && probe_ok && !(|probe_way_hit),
          pline: {i_tlb_result[2].ppn, i_pf1_line[LINE_OFF_W-1:0]},
          set_hi: i_pf1_line[IC_SET_W-1:LINE_OFF_W]
      };

  // Data parity of every way of each bank read. Bank b sits under tag bank
  // b/2, which F0 reads at the same row, and holds half b%2 of its lines.
  for (genvar b = 0; b < IC_BANKS; b++) begin : g_data_check
    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      localparam int PAR_LSB = IC_DATA_PAR_LSB + w * IC_LINE_WORDS + (b % 2) * IC_HALF_WORDS;
      logic [IC_HALF_WORDS-1:0] parity;
      logic [IC_HALF_WORDS-1:0] word_bad;
      assign parity = i_ram_tags[b/2][PAR_LSB+:IC_HALF_WORDS];
      for (genvar i = 0; i < IC_HALF_WORDS; i++) begin : g_word
        assign word_bad[i] = ^{i_ram_data[b][w][i*IC_WORD_BITS+:IC_WORD_BITS], parity[i]};
      end
      assign data_bad[b][w] = |word_bad;
    end
  end

  // Tag parity and equal tags of every tag bank read
  for (genvar t = 0; t < IC_TAG_BANKS; t++) begin : g_tag_check
    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      logic [IC_TAG_W-1:0] tag;
      assign tag = i_ram_tags[t][w*IC_TAG_W+:IC_TAG_W];
      assign tag_bad[t][w] = ^{tag, i_ram_tags[t][IC_TAG_PAR_LSB+w]};
      for (genvar v = 0; v < IC_WAYS; v++) begin : g_other
        if (v == w) begin : g_self
          assign same_tag[t][w][v] = 1'b0;
        end else begin : g_pair
          assign same_tag[t][w][v] =
              (i_ram_tags[t][w*IC_TAG_W+:IC_TAG_W] == i_ram_tags[t][v*IC_TAG_W+:IC_TAG_W]);
        end
      end
    end
  end

  // Bad ways per requester: the four half-lines and the probe, which reads
  // tags only
  for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_req_check
    if (r == IC_PROBE_REQ) begin : g_probe
      assign req_read[r]     = i_pf1_valid;
      assign req_tag_bank[r] = i_pf1_line[1:0];
    end else begin : g_half
      assign req_read[r]     = i_f1_valid && i_f1_read[r];
      assign req_tag_bank[r] = f1_addr[r][2:1];
    end

    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      logic dup;
      logic bad_data;
      assign dup = |(same_tag[req_tag_bank[r]][w] & i_meta_valid[r]);
      if (r == IC_PROBE_REQ) begin : g_no_data
        assign bad_data = 1'b0;
      end else begin : g_data
        assign bad_data = data_bad[f1_addr[r][2:0]][w];
      end
      assign way_bad[r][w] = req_read[r] && i_meta_valid[r][w] &&
          (tag_bad[req_tag_bank[r]][w] || dup || bad_data);
    end

    assign o_inval[r] = '{set: meta_set[r], ways: way_bad[r]};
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

  // Parity event, registered to keep the check off the port budget
  logic ev_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_parity_r <= 1'b0;
    end else begin
      ev_parity_r <= |way_bad;
    end
  end

  assign o_ev_parity = ev_parity_r;

  logic unused_rows;
  assign unused_rows = ^{i_ram_tags[0][IC_DATA_PAR_LSB-1:IC_TAG_PAR_LSB+IC_WAYS],
                         i_ram_tags[1][IC_DATA_PAR_LSB-1:IC_TAG_PAR_LSB+IC_WAYS],
                         i_ram_tags[2][IC_DATA_PAR_LSB-1:IC_TAG_PAR_LSB+IC_WAYS],
                         i_ram_tags[3][IC_DATA_PAR_LSB-1:IC_TAG_PAR_LSB+IC_WAYS]};

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  // An invalidated way is not hit in the next cycle, a read that matches a
  // bad way misses, and the event pulses with every invalidation
  way_inval_t [IC_FILL_REQS-1:0] inval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inval_r <= '0;
    else inval_r <= o_inval;
  end

  // Judged only from a cycle out of reset, as in lk_icache_fill's a_ar_stable
  a_parity_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_rst_n && |way_bad |=> o_ev_parity)
  else $error("lk_icache_check: invalidation without a parity event");

  a_parity_event_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_ev_parity |-> $past(
      |way_bad
  ))
  else $error("lk_icache_check: parity event without an invalidation");

  for (genvar h = 0; h < HALVES; h++) begin : g_parity_check
    logic [IC_WAYS-1:0] tag_match;
    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      assign tag_match[w] = i_meta_valid[h][w] &&
          (i_ram_tags[f1_addr[h][2:1]][w*IC_TAG_W+:IC_TAG_W] == i_tlb_result[h/2].ppn);
    end

    a_one_way_hits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
        req_read[h] && tlb_hit[h/2] |-> $onehot0(
        way_hit[h]
    ))
    else $error("lk_icache_check: half-line %0d hits two ways", h);

    a_bad_way_misses :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
        req_read[h] && tlb_hit[h/2] && |(tag_match & way_bad[h]) |-> !hit[h] && o_fill_req[h].valid)
    else $error("lk_icache_check: half-line %0d hit a way with bad parity", h);

    for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_prev
      a_inval_not_hit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
          req_read[h] && (meta_set[h] == inval_r[r].set) |-> (way_hit[h] & inval_r[r].ways) == '0)
      else $error("lk_icache_check: half-line %0d hit a way invalidated in the cycle before", h);
    end
  end
`endif

endmodule
