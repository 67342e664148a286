// L0 pair predictor and main target array
//
// The main array is 1,024 sets of four ways, each way two RAM copies so both blocks of a pair are
// looked up every cycle. P0 presents the set address, P1 compares tags, picks the lowest hitting
// way and forms the block's fall-through and candidate lines, and lk_bp_sel registers the result
// for P2.
// Updates read the set through copy 1 in a cycle without a second lookup and put the merged or
// newly allocated entry into its way's write buffer in the next cycle. The L0 sits in its own
// submodule and answers in P1 for the block that ends the pair.
module lk_btb
  import lk_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  p0_lookup_t        i_p0,
    input  p0_lookup_t        i_p1,
    input  logic              i_l0_enable,
    output l0_result_t        o_l0,
    input  l0_write_t         i_l0_write,
    input  logic              i_l0_claim,
    input  logic              i_l0_lone,
    input  logic              i_corrected,
    output btb_result_t [1:0] o_p1_result,
    output logic        [1:0] o_p1_valid,
    input  btb_update_t       i_upd,
    output logic              o_upd_room,
    input  walk_t             i_walk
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

  localparam int LOOKUPS = 2;
  localparam int LINES = 5;
  localparam int LONG_W = PC_W - 1;
  localparam logic [PAGE_OFF_W-LINE_OFF_W-1:0] LAST_LINE_OF_PAGE = '1;
  localparam int WBUF_ENTRIES = 2;
  localparam int WBUF_CNT_W = $clog2(WBUF_ENTRIES) + 1;

  typedef logic [BTB_SET_W-1:0] set_t;
  typedef logic [BTB_TAG_W-1:0] tag_t;

  typedef struct packed {
    logic                             valid;
    tag_t                             tag;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    logic [LONG_W-1:0]                long_target;
    slot_t                            long_slot;
    logic [LONG_W-1:0]                second_target;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  function automatic set_t btb_set(input logic [20:1] start);
    return start[10:1] ^ start[20:11];
  endfunction

  function automatic tag_t btb_tag(input logic [34:11] start);
    return start[22:11] ^ start[34:23];
  endfunction

  // Inputs outside the index, tag and entry
  logic unused_inputs;
  assign unused_inputs = ^{i_p0.clear_slots, i_upd.start[PC_W-1:35], i_upd.start[0],
                           i_upd.long_target[0], i_upd.second_target[0],
                           i_p0.pred_valid, i_p0.pred_start, i_p0.pred_upd, i_p0.sel_key, i_p0.sel_upd};

  // P0 set addresses
  logic [LOOKUPS-1:0] lookup_en;
  set_t [LOOKUPS-1:0] lookup_set;
  logic [LOOKUPS-1:0] rd_en;
  set_t [LOOKUPS-1:0] rd_addr;

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_p0
    assign lookup_en[k]  = i_p0.valid && i_p0.blk_valid[k];
    assign lookup_set[k] = btb_set(i_p0.start[k][20:1]);
  end

  assign rd_en   = lookup_en;
  assign rd_addr = lookup_set;

  // P0 to P1 registers
  logic [LOOKUPS-1:0] p1_valid_r;
  pc_t  [LOOKUPS-1:0] p1_start_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      p1_valid_r <= '0;
    end else begin
      p1_valid_r <= lookup_en;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LOOKUPS; k++) begin
      if (lookup_en[k]) begin
        p1_start_r[k] <= i_p0.start[k];
      end
    end
  end

  // Update read to write registers
  logic                                       upd_wr_r;
  set_t                                       upd_set_r;
  tag_t                                       upd_tag_r;
  logic                                       upd_hit_r;
  logic       [BTB_WAY_W-1:0]                 upd_way_r;
  logic       [    SLOTS-1:0]                 upd_known_r;
  slot_type_e [    SLOTS-1:0]                 upd_types_r;
  logic       [    SLOTS-1:0][NEAR_OFF_W-1:0] upd_offsets_r;
  logic                                       upd_long_valid_r;
  logic       [   LONG_W-1:0]                 upd_long_target_r;
  slot_t                                      upd_long_slot_r;
  logic                                       upd_second_valid_r;
  logic       [   LONG_W-1:0]                 upd_second_target_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      upd_wr_r <= 1'b0;
    end else begin
      upd_wr_r <= i_upd.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd.valid) begin
      upd_set_r           <= btb_set(i_upd.start[20:1]);
      upd_tag_r           <= btb_tag(i_upd.start[34:11]);
      upd_hit_r           <= i_upd.hit;
      upd_way_r           <= i_upd.way;
      upd_known_r         <= i_upd.known;
      upd_types_r         <= i_upd.types;
      upd_offsets_r       <= i_upd.offsets;
      upd_long_valid_r    <= i_upd.long_valid;
      upd_long_target_r   <= i_upd.long_target[PC_W-1:1];
      upd_long_slot_r     <= i_upd.long_slot;
      upd_second_valid_r  <= i_upd.second_valid;
      upd_second_target_r <= i_upd.second_target[PC_W-1:1];
    end
  end

  // Ways
  logic   [BTB_WAYS-1:0]                              wr_en;
  entry_t                                             upd_entry;
  entry_t [BTB_WAYS-1:0]                              upd_old;
  logic   [BTB_WAYS-1:0][   LOOKUPS-1:0][ENTRY_W-1:0] rd_data;
  logic   [BTB_WAYS-1:0][   ENTRY_W-1:0]              upd_rd_data;
  logic   [BTB_WAYS-1:0][WBUF_CNT_W-1:0]              way_count;

  for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
    lk_btb_way #(
        .DEPTH  (BTB_SETS),
        .WIDTH  (ENTRY_W),
        .ENTRIES(WBUF_ENTRIES)
    ) u_way (
        .i_clk      (i_clk),
        .i_rst_n    (rst_n_r),
        .i_rd_en    (rd_en),
        .i_rd_addr  (rd_addr),
        .o_rd_data  (rd_data[w]),
        .i_upd_en   (i_upd.valid),
        .i_upd_addr (btb_set(i_upd.start[20:1])),
        .o_upd_data (upd_rd_data[w]),
        .i_wr_en    (wr_en[w]),
        .i_wr_addr  (upd_set_r),
        .i_wr_data  (upd_entry),
        .i_fill_en  (i_walk.valid),
        .i_fill_addr(i_walk.row[BTB_SET_W-1:0]),
        .i_fill_data('0),
        .o_count    (way_count[w])
    );
  end

  // Room for the write-back of an update issued now, after the one still to come from the last
  always_comb begin
    o_upd_room = open_r;
    for (int w = 0; w < BTB_WAYS; w++) begin
      if ((int'(way_count[w]) + int'(upd_wr_r)) >= WBUF_ENTRIES) o_upd_room = 1'b0;
    end
  end

  // P1 tag compare and way select. Updates keep a tag in one way of its set, so at most one way
  // hits. The lowest hitting way is taken all the same.
  btb_result_t [LOOKUPS-1:0] result_nxt;

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_p1
    tag_t                    lookup_tag;
    logic   [  BTB_WAYS-1:0] way_hit;
    logic   [  BTB_WAYS-1:0] way_first;
    logic   [   ENTRY_W-1:0] hit_bits;
    entry_t                  hit_entry;
    logic   [ BTB_WAY_W-1:0] hit_way;
    pc_t                     start;
    line_t                   line;
    logic                    page_end;
    logic   [SLOT_CNT_W-1:0] nslots;

    assign start      = p1_start_r[k];
    assign lookup_tag = btb_tag(start[34:11]);

    for (genvar w = 0; w < BTB_WAYS; w++) begin : g_cmp
      entry_t way_entry;
      logic   unused_way_payload;
      assign way_entry = entry_t'(rd_data[w][k]);
      assign way_hit[w] = way_entry.valid && (way_entry.tag == lookup_tag);
      assign unused_way_payload = ^{way_entry.types, way_entry.offsets, way_entry.long_target,
                                    way_entry.long_slot, way_entry.second_target};
    end

    assign way_first = way_hit & (~way_hit + BTB_WAYS'(1));

    always_comb begin
      hit_bits = '0;
      hit_way  = '0;
      for (int w = 0; w < BTB_WAYS; w++) begin
        hit_bits = hit_bits | (rd_data[w][k] & {ENTRY_W{way_first[w]}});
        hit_way  = hit_way | (BTB_WAY_W'(w) & {BTB_WAY_W{way_first[w]}});
      end
    end

    assign hit_entry = entry_t'(hit_bits);

    logic unused_hit_key;
    assign unused_hit_key = ^{hit_entry.valid, hit_entry.tag};

    // Block geometry and near-target lines
    assign line = start[PC_W-1:LINE_OFF_W];
    assign page_end = (start[PAGE_OFF_W-1:LINE_OFF_W] == LAST_LINE_OF_PAGE) && start[5];
    assign nslots = page_end ? SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(start[4:1]) : SLOT_CNT_W'(SLOTS);

    always_comb begin
      result_nxt[k] = '0;
      result_nxt[k].hit = |way_hit;
      result_nxt[k].way = hit_way;
      result_nxt[k].types = hit_entry.types;
      result_nxt[k].offsets = hit_entry.offsets;
      result_nxt[k].long_target = {hit_entry.long_target, 1'b0};
      result_nxt[k].long_slot = hit_entry.long_slot;
      result_nxt[k].second_target = {hit_entry.second_target, 1'b0};
      result_nxt[k].nslots = nslots;
      result_nxt[k].fall_through = start + PC_W'({nslots, 1'b0});
      result_nxt[k].line_cross    = (start[5] && (start[4:1] != '0) && !page_end)
                                  ? SLOT_W'(-start[4:1]) : '0;
      for (int l = 0; l < LINES; l++) begin
        result_nxt[k].lines[l] = line + LINE_W'(l) - LINE_W'(1);
      end
    end
  end

  assign o_p1_result = result_nxt;
  assign o_p1_valid  = p1_valid_r;

  // Update merge or allocation on the set read through copy 0. The update merges into the way
  // its lookup hit while that way still holds the tag, else into the way that holds the tag now
  // (an older update may have installed the block since its lookup), and allocates only when no
  // way holds it. The way to write is a one-hot from the tag match of every way, so the late RAM
  // data passes one compare, a four-way priority and one AND-OR before the write enables.
  // A second-target update merges by the same rule but never allocates, so it is dropped when
  // no way holds its tag.
  logic [ BTB_WAYS-1:0] upd_way_valid;
  logic [ BTB_WAYS-1:0] upd_tag_match;
  logic [ BTB_WAYS-1:0] upd_named;
  logic [ BTB_WAYS-1:0] upd_match_first;
  logic [ BTB_WAYS-1:0] upd_merge_sel;
  logic [  ENTRY_W-1:0] upd_merge_bits;
  logic [ BTB_WAYS-1:0] upd_free_first;
  logic [ BTB_WAYS-1:0] upd_victim;
  logic [ BTB_WAYS-1:0] upd_alloc;
  logic [ BTB_WAYS-1:0] upd_sel;
  logic                 upd_still;
  logic                 upd_merge;
  logic                 upd_any_free;
  logic                 upd_write;
  logic [BTB_WAY_W-1:0] victim_r;

  for (genvar w = 0; w < BTB_WAYS; w++) begin : g_upd_way
    assign upd_old[w]       = entry_t'(upd_rd_data[w]);
    assign upd_way_valid[w] = upd_old[w].valid;
    assign upd_tag_match[w] = upd_old[w].valid && (upd_old[w].tag == upd_tag_r);
    assign upd_named[w]     = upd_way_r == BTB_WAY_W'(w);
    assign upd_victim[w]    = victim_r == BTB_WAY_W'(w);
  end

  assign upd_still       = upd_hit_r && |(upd_tag_match & upd_named);
  assign upd_match_first = upd_tag_match & (~upd_tag_match + BTB_WAYS'(1));
  assign upd_merge       = |upd_tag_match;
  assign upd_merge_sel   = upd_still ? upd_named : upd_match_first;
  assign upd_any_free    = !(&upd_way_valid);
  assign upd_free_first  = ~upd_way_valid & (upd_way_valid + BTB_WAYS'(1));
  assign upd_alloc       = upd_any_free ? upd_free_first : upd_victim;
  assign upd_sel         = upd_merge ? upd_merge_sel : upd_alloc;
  assign upd_write       = upd_wr_r && (upd_merge || !upd_second_valid_r);

  always_comb begin
    upd_merge_bits = '0;
    for (int w = 0; w < BTB_WAYS; w++) begin
      upd_merge_bits = upd_merge_bits | (upd_old[w] & {ENTRY_W{upd_merge_sel[w]}});
    end
  end

  always_comb begin
    if (upd_merge) begin
      upd_entry = entry_t'(upd_merge_bits);
    end else begin
      upd_entry       = '0;
      upd_entry.valid = 1'b1;
      upd_entry.tag   = upd_tag_r;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (upd_known_r[slot]) begin
        upd_entry.types[slot]   = upd_types_r[slot];
        upd_entry.offsets[slot] = upd_offsets_r[slot];
      end
    end
    if (upd_long_valid_r) begin
      upd_entry.long_target = upd_long_target_r;
      upd_entry.long_slot   = upd_long_slot_r;
    end
    if (upd_second_valid_r) begin
      upd_entry.second_target = upd_second_target_r;
    end
  end

  // Round-robin victim, used only when every way of the set is valid
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      victim_r <= '0;
    end else if (upd_wr_r && !upd_second_valid_r && !upd_merge && !upd_any_free) begin
      victim_r <= victim_r + BTB_WAY_W'(1);
    end
  end

  // Update write-back into one way's buffer
  assign wr_en = {BTB_WAYS{upd_write}} & upd_sel;

  // L0. A claim taken up with no correction in P2 was right, and confirms its entry unless it
  // went on alone where the select entry gave a second block.
  logic l0_right;

  assign l0_right = i_l0_claim && !i_corrected && !i_l0_lone;

  lk_btb_l0 u_l0 (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_flush     (i_walk.valid),
      .i_p0        (i_p0),
      .i_p1        (i_p1),
      .i_enable    (i_l0_enable),
      .o_l0        (o_l0),
      .i_write     (i_l0_write),
      .i_claim_used(i_l0_claim),
      .i_claim_ok  (l0_right)
  );

`ifndef SYNTHESIS
  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  a_no_second_lookup_in_update :
  assert property (@(posedge i_clk) disable iff (checks_off) i_upd.valid |-> !lookup_en[1])
  else $error("lk_btb: second lookup in the read cycle of an update");

  a_update_has_room :
  assert property (@(posedge i_clk) disable iff (checks_off) i_upd.valid |-> o_upd_room)
  else $error("lk_btb: update issued without write buffer room");

  a_walk_alone :
  assert property (@(posedge i_clk) disable iff (checks_off)
    i_walk.valid |-> !i_p0.valid && !i_upd.valid && !upd_wr_r && !i_l0_write.valid)
  else $error("lk_btb: lookup, update or L0 write during the walk");

  a_update_known :
  assert property (@(posedge i_clk) disable iff (checks_off) i_upd.valid |-> !$isunknown(
      {i_upd.start, i_upd.hit, i_upd.way, i_upd.known, i_upd.long_valid, i_upd.second_valid}
  ))
  else $error("lk_btb: update with unknown control fields");

  a_update_writes_one_way :
  assert property (@(posedge i_clk) disable iff (checks_off) upd_write |-> $onehot(wr_en))
  else $error("lk_btb: update write-back not to exactly one way");

  a_second_target_alone :
  assert property (@(posedge i_clk) disable iff (checks_off) i_upd.valid && i_upd.second_valid |->
      (i_upd.known == '0) && !i_upd.long_valid)
  else $error("lk_btb: second-target update with known slots or a long target");

  a_second_target_no_alloc :
  assert property (@(posedge i_clk) disable iff (checks_off) upd_wr_r && upd_second_valid_r |->
      (wr_en & ~upd_tag_match) == '0)
  else $error("lk_btb: second-target update writes a way without its tag");

  // The set as the write-back leaves it holds each valid tag in one way only
  entry_t [BTB_WAYS-1:0] upd_after;
  logic                  upd_after_dup;

  always_comb begin
    upd_after_dup = 1'b0;
    for (int w = 0; w < BTB_WAYS; w++) begin
      upd_after[w] = wr_en[w] ? upd_entry : upd_old[w];
    end
    for (int a = 0; a < BTB_WAYS; a++) begin
      for (int b = a + 1; b < BTB_WAYS; b++) begin
        if (upd_after[a].valid && upd_after[b].valid && upd_after[a].tag == upd_after[b].tag) begin
          upd_after_dup = 1'b1;
        end
      end
    end
  end

  a_update_one_way_per_tag :
  assert property (@(posedge i_clk) disable iff (checks_off) upd_wr_r |-> !upd_after_dup)
  else
    $error("lk_btb: update write-back leaves tag %h in two ways of set %0d", upd_tag_r, upd_set_r);

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_hit_check
    a_lookup_one_way :
    assert property (@(posedge i_clk) disable iff (checks_off) p1_valid_r[k] |-> $onehot0(
        g_p1[k].way_hit
    ))
    else $error("lk_btb: lookup %0d hit more than one way", k);
  end
`endif

endmodule
