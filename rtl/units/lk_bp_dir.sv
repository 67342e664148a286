// Direction tables: base counters and four tagged tables
//
// Each table has one RAM copy per lookup. P0 presents the row addresses and registers the lookup
// tags, P1 picks the base entry out of its row, compares the tags and resolves provider and
// alternate per slot, and lk_bp_sel registers the block's direction record for P2. The record
// carries the link of the lookup's tagged indices, which the FTQ keeps so that the block's update
// indexes the same entries. An update reads its base row and tagged entries through copy 1 in a cycle without a second lookup and puts
// the rows that change into the RAMs' write buffers in the next cycle. A tagged RAM row holds the
// two entries of an even and odd index, so the write-back carries the other entry as read.
module lk_bp_dir
  import lk_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  p0_lookup_t        i_p0,
    input  hist_snap_t  [1:0] i_p0_snap,
    output dir_pred_t   [1:0] o_p1_dir,
    output logic        [1:0] o_p1_valid,
    input  dir_update_t       i_upd,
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
  localparam int BASE_IDX_W = BASE_ROW_W + $clog2(BASE_PER_ROW);
  localparam int ENTRY_SEL_W = $clog2(BASE_PER_ROW);
  localparam int ENTRY_W = 2 * SLOTS;
  localparam int ROW_W = BASE_PER_ROW * ENTRY_W;
  localparam logic [1:0] CTR_RESET = 2'b01;
  localparam int WBUF_ENTRIES = 4;
  localparam int WBUF_CNT_W = $clog2(WBUF_ENTRIES) + 1;

  typedef logic [SLOTS-1:0][1:0] entry_t;
  typedef entry_t [BASE_PER_ROW-1:0] row_t;

  typedef struct packed {
    logic [TAGE_TAG_W-1:0] tag;
    logic [SLOTS-1:0]      slot_valid;
    logic [SLOTS-1:0][2:0] ctr;
    logic [1:0]            u;
  } tagged_t;

  localparam int TAGGED_PER_ROW = 2;
  localparam int TAGGED_HALF_W = $clog2(TAGGED_PER_ROW);
  localparam int TAGGED_ROWS = TAGE_ROWS / TAGGED_PER_ROW;
  localparam int TAGGED_ROW_IDX_W = TAGE_IDX_W - TAGGED_HALF_W;

  // Pairs of entries on 256x256 macros, two per copy and table. The default
  // charge tiles a copy onto twenty 512x8 macros, which do not route.
  localparam int TAGGED_MACRO_CHARGE_BITS = 16384;

  typedef tagged_t [TAGGED_PER_ROW-1:0] tagged_row_t;

  typedef logic [TAGE_TABLES-1:0][TAGE_IDX_W-1:0] tagged_idx_t;
  typedef logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0] tagged_tag_t;

  function automatic logic [BASE_IDX_W-1:0] base_index(input logic [24:1] start);
    return start[12:1] ^ start[24:13];
  endfunction

  function automatic tagged_idx_t tagged_index(input logic [20:1] start, input tagged_idx_t fold,
                                               input dir_link_t link);
    tagged_idx_t index;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      index[t] = start[10:1] ^ start[20:11] ^ fold[t] ^ ((t > 0) ? link : '0);
    end
    return index;
  endfunction

  function automatic tagged_tag_t tagged_tag(
      input logic [9:1] start_low, input logic [29:21] start_high, input tagged_tag_t fold,
      input logic [TAGE_TABLES-1:0][TAGE_TAG_W-2:0] fold2);
    tagged_tag_t tag;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      tag[t] = start_low ^ start_high ^ fold[t] ^ {fold2[t], 1'b0};
    end
    return tag;
  endfunction

  // Inputs outside the index and tag functions
  logic unused_inputs;
  assign unused_inputs = ^{i_p0_snap[0].ptr[GHIST_PTR_W-1:SLOT_CNT_W], i_p0_snap[0].phist,
                           i_p0_snap[1].ptr[GHIST_PTR_W-1:SLOT_CNT_W], i_p0_snap[1].phist,
                           i_p0.clear_slots, i_p0.pred_start, i_p0.sel_key,
                           i_p0.start[0][PC_W-1:30], i_p0.start[0][0], i_p0.start[1][PC_W-1:30],
                           i_p0.start[1][0], i_upd.start[PC_W-1:30], i_upd.start[0],
                           i_upd.snap.ptr, i_upd.snap.phist};

  // P0 row addresses and tags
  logic        [   LOOKUPS-1:0]                 lookup_en;
  dir_link_t   [   LOOKUPS-1:0]                 lookup_link;
  logic        [   LOOKUPS-1:0][BASE_IDX_W-1:0] lookup_idx;
  tagged_idx_t [   LOOKUPS-1:0]                 lookup_tagged_early;
  tagged_idx_t [   LOOKUPS-1:0]                 lookup_tagged_idx;
  tagged_tag_t [   LOOKUPS-1:0]                 lookup_tag;
  logic        [BASE_IDX_W-1:0]                 upd_idx;
  tagged_idx_t                                  upd_tagged_idx;
  tagged_tag_t                                  upd_tag;
  logic        [   LOOKUPS-1:0]                 rd_en;
  logic        [   LOOKUPS-1:0][BASE_ROW_W-1:0] rd_addr;

  // The blocks between a snapshot and its lookup. For B1 the older one's length is the step
  // between the pair's two snapshots, and a restart block has none.
  assign lookup_link[0] = i_p0.pred_valid ? dir_link_of(
      i_p0_snap[1].ptr[SLOT_CNT_W-1:0] - i_p0_snap[0].ptr[SLOT_CNT_W-1:0], i_p0.pred_upd
  ) : '0;
  assign lookup_link[1] = dir_link_of(
      SLOT_CNT_W'(i_p0.pred_upd.nt_count + SLOT_CNT_W'(i_p0.pred_upd.taken)), i_p0.sel_upd
  );

  // Each block of the pair indexes on its own snapshot. Its folded history comes last, so the
  // tagged tables take it apart from the rest of the index.
  for (genvar k = 0; k < LOOKUPS; k++) begin : g_p0
    assign lookup_en[k] = i_p0.valid && i_p0.blk_valid[k];
    assign lookup_idx[k] = base_index(i_p0.start[k][24:1]);
    assign lookup_tagged_early[k] = tagged_index(i_p0.start[k][20:1], '0, lookup_link[k]);
    assign lookup_tagged_idx[k] = lookup_tagged_early[k] ^ i_p0_snap[k].fold_idx;
    assign lookup_tag[k] = tagged_tag(
        i_p0.start[k][9:1], i_p0.start[k][29:21], i_p0_snap[k].fold_tag, i_p0_snap[k].fold_tag2
    );
  end

  // An update borrows copy 1 for its reads, in a cycle without a second lookup
  assign upd_idx = base_index(i_upd.start[24:1]);
  assign upd_tagged_idx = tagged_index(i_upd.start[20:1], i_upd.snap.fold_idx, i_upd.link);
  assign upd_tag = tagged_tag(
      i_upd.start[9:1], i_upd.start[29:21], i_upd.snap.fold_tag, i_upd.snap.fold_tag2
  );
  assign rd_en = lookup_en;
  assign rd_addr[0] = lookup_idx[0][BASE_IDX_W-1:ENTRY_SEL_W];
  assign rd_addr[1] = lookup_idx[1][BASE_IDX_W-1:ENTRY_SEL_W];

  // P0 to P1 registers
  logic        [LOOKUPS-1:0]                                     p1_valid_r;
  logic        [LOOKUPS-1:0][ENTRY_SEL_W-1:0]                    p1_sel_r;
  tagged_tag_t [LOOKUPS-1:0]                                     p1_tag_r;
  logic        [LOOKUPS-1:0][TAGE_TABLES-1:0][TAGGED_HALF_W-1:0] p1_half_r;
  dir_link_t   [LOOKUPS-1:0]                                     p1_link_r;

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
        p1_sel_r[k]  <= lookup_idx[k][ENTRY_SEL_W-1:0];
        p1_tag_r[k]  <= lookup_tag[k];
        p1_link_r[k] <= lookup_link[k];
        for (int t = 0; t < TAGE_TABLES; t++) begin
          p1_half_r[k][t] <= lookup_tagged_idx[k][t][TAGGED_HALF_W-1:0];
        end
      end
    end
  end

  // Update read to write registers
  logic                          upd_wr_r;
  logic        [ BASE_ROW_W-1:0] upd_row_r;
  logic        [ENTRY_SEL_W-1:0] upd_sel_r;
  tagged_idx_t                   upd_tagged_idx_r;
  tagged_tag_t                   upd_tag_r;
  logic        [      SLOTS-1:0] upd_cond_r;
  logic        [      SLOTS-1:0] upd_taken_r;
  logic        [      SLOTS-1:0] upd_pred_taken_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      upd_wr_r <= 1'b0;
    end else begin
      upd_wr_r <= i_upd.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd.valid) begin
      upd_row_r        <= upd_idx[BASE_IDX_W-1:ENTRY_SEL_W];
      upd_sel_r        <= upd_idx[ENTRY_SEL_W-1:0];
      upd_tagged_idx_r <= upd_tagged_idx;
      upd_tag_r        <= upd_tag;
      upd_cond_r       <= i_upd.cond;
      upd_taken_r      <= i_upd.taken;
      upd_pred_taken_r <= i_upd.pred_taken;
    end
  end

  // Base table
  logic                                   wr_en;
  row_t                                   walk_row;
  logic [    LOOKUPS-1:0][     ROW_W-1:0] rd_data;
  row_t [    LOOKUPS-1:0]                 rd_row;
  row_t                                   upd_row;
  row_t                                   upd_rd_row;
  logic [      ROW_W-1:0]                 upd_rd_data;
  logic [ WBUF_CNT_W-1:0]                 base_count;
  logic [TAGE_TABLES-1:0][WBUF_CNT_W-1:0] tagged_count;

  assign walk_row   = {(ROW_W / 2) {CTR_RESET}};
  assign upd_rd_row = row_t'(upd_rd_data);
  assign wr_en      = upd_wr_r && (upd_row != upd_rd_row);

  lk_ram_2copy_wbuf #(
      .DEPTH  (BASE_ROWS),
      .WIDTH  (ROW_W),
      .ENTRIES(WBUF_ENTRIES)
  ) u_base (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_r),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .i_upd_en   (i_upd.valid),
      .i_upd_addr (upd_idx[BASE_IDX_W-1:ENTRY_SEL_W]),
      .o_upd_data (upd_rd_data),
      .i_wr_en    (wr_en),
      .i_wr_addr  (upd_row_r),
      .i_wr_data  (upd_row),
      .i_fill_en  (i_walk.valid),
      .i_fill_addr(i_walk.row),
      .i_fill_data(walk_row),
      .o_count    (base_count)
  );

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_rd_row
    assign rd_row[k] = row_t'(rd_data[k]);
  end

  // Tagged tables
  tagged_t     [TAGE_TABLES-1:0]                                       tagged_upd;
  tagged_t     [TAGE_TABLES-1:0][LOOKUPS-1:0]                          tagged_rd;
  tagged_row_t [TAGE_TABLES-1:0][LOOKUPS-1:0]                          tagged_rd_row;
  tagged_row_t [TAGE_TABLES-1:0]                                       tagged_upd_row;
  logic        [TAGE_TABLES-1:0][LOOKUPS-1:0][$bits(tagged_row_t)-1:0] tagged_rd_data;
  logic        [TAGE_TABLES-1:0][LOOKUPS-1:0][   TAGGED_ROW_IDX_W-1:0] tagged_addr_early;
  logic        [TAGE_TABLES-1:0][LOOKUPS-1:0][   TAGGED_ROW_IDX_W-1:0] tagged_addr_late;

  for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_tagged
    tagged_row_t                           upd_row_t;
    logic                                  wr_en_t;
    logic        [$bits(tagged_row_t)-1:0] upd_rd_data_t;

    for (genvar k = 0; k < LOOKUPS; k++) begin : g_copy
      assign tagged_addr_early[t][k] = lookup_tagged_early[k][t][TAGE_IDX_W-1:TAGGED_HALF_W];
      assign tagged_addr_late[t][k]  = i_p0_snap[k].fold_idx[t][TAGE_IDX_W-1:TAGGED_HALF_W];
      assign tagged_rd_row[t][k]     = tagged_row_t'(tagged_rd_data[t][k]);
      assign tagged_rd[t][k]         = tagged_rd_row[t][k][p1_half_r[k][t]];
    end

    // The update's own entry comes from the half its index names
    always_comb begin
      upd_row_t = tagged_upd_row[t];
      upd_row_t[upd_tagged_idx_r[t][TAGGED_HALF_W-1:0]] = tagged_upd[t];
    end

    assign tagged_upd_row[t] = tagged_row_t'(upd_rd_data_t);
    assign wr_en_t = upd_wr_r && (upd_row_t != tagged_upd_row[t]);

    lk_bp_dir_table #(
        .DEPTH(TAGGED_ROWS),
        .WIDTH($bits(tagged_row_t)),
        .MACRO_CHARGE_BITS(TAGGED_MACRO_CHARGE_BITS),
        .ENTRIES(WBUF_ENTRIES)
    ) u_table (
        .i_clk      (i_clk),
        .i_rst_n    (rst_n_r),
        .i_rd_en    (rd_en),
        .i_rd_early (tagged_addr_early[t]),
        .i_rd_late  (tagged_addr_late[t]),
        .o_rd_data  (tagged_rd_data[t]),
        .i_upd_en   (i_upd.valid),
        .i_upd_addr (upd_tagged_idx[t][TAGE_IDX_W-1:TAGGED_HALF_W]),
        .o_upd_data (upd_rd_data_t),
        .i_wr_en    (wr_en_t),
        .i_wr_addr  (upd_tagged_idx_r[t][TAGE_IDX_W-1:TAGGED_HALF_W]),
        .i_wr_data  (upd_row_t),
        .i_fill_en  (i_walk.valid),
        .i_fill_addr(i_walk.row[TAGGED_ROW_IDX_W-1:0]),
        .i_fill_data('0),
        .o_count    (tagged_count[t])
    );
  end

  // Room for the write-back of an update issued now, after the one still to come from the last
  always_comb begin
    o_upd_room = open_r && ((int'(base_count) + int'(upd_wr_r)) < WBUF_ENTRIES);
    for (int t = 0; t < TAGE_TABLES; t++) begin
      if ((int'(tagged_count[t]) + int'(upd_wr_r)) >= WBUF_ENTRIES) o_upd_room = 1'b0;
    end
  end

  // New contents from the rows read by the update
  logic   [TAGE_TABLES-1:0][TAGE_TAG_W-1:0]      upd_rd_tag;
  logic   [TAGE_TABLES-1:0][     SLOTS-1:0]      upd_rd_valid;
  logic   [TAGE_TABLES-1:0][     SLOTS-1:0][2:0] upd_rd_ctr;
  logic   [TAGE_TABLES-1:0][           1:0]      upd_rd_u;
  logic   [TAGE_TABLES-1:0][TAGE_TAG_W-1:0]      upd_new_tag;
  logic   [TAGE_TABLES-1:0][     SLOTS-1:0]      upd_new_valid;
  logic   [TAGE_TABLES-1:0][     SLOTS-1:0][2:0] upd_new_ctr;
  logic   [TAGE_TABLES-1:0][           1:0]      upd_new_u;
  entry_t                                        upd_new_base;

  for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_upd_fields
    tagged_t upd_rd;
    assign upd_rd                   = tagged_upd_row[t][upd_tagged_idx_r[t][TAGGED_HALF_W-1:0]];
    assign upd_rd_tag[t]            = upd_rd.tag;
    assign upd_rd_valid[t]          = upd_rd.slot_valid;
    assign upd_rd_ctr[t]            = upd_rd.ctr;
    assign upd_rd_u[t]              = upd_rd.u;
    assign tagged_upd[t].tag        = upd_new_tag[t];
    assign tagged_upd[t].slot_valid = upd_new_valid[t];
    assign tagged_upd[t].ctr        = upd_new_ctr[t];
    assign tagged_upd[t].u          = upd_new_u[t];
  end

  // i_check only arms the submodules' assertions, so the reset may stay on it
  lk_bp_dir_update u_update (
      .i_clk       (i_clk),
      .i_check     (upd_wr_r && rst_n_r),
      .i_cond      (upd_cond_r),
      .i_taken     (upd_taken_r),
      .i_pred_taken(upd_pred_taken_r),
      .i_lookup_tag(upd_tag_r),
      .i_base      (upd_rd_row[upd_sel_r]),
      .i_tag       (upd_rd_tag),
      .i_slot_valid(upd_rd_valid),
      .i_ctr       (upd_rd_ctr),
      .i_u         (upd_rd_u),
      .o_base      (upd_new_base),
      .o_tag       (upd_new_tag),
      .o_slot_valid(upd_new_valid),
      .o_ctr       (upd_new_ctr),
      .o_u         (upd_new_u)
  );

  always_comb begin
    upd_row = upd_rd_row;
    upd_row[upd_sel_r] = upd_new_base;
  end

  // P1 provider and alternate select into the P2 register
  dir_pred_t [LOOKUPS-1:0]                             p1_dir;
  logic      [LOOKUPS-1:0][SLOTS-1:0][TAGE_TABLES-1:0] p1_provider_hot;
  logic      [LOOKUPS-1:0][SLOTS-1:0]                  p1_provider_taken;

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_p1
    logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0]      rd_tag;
    logic [TAGE_TABLES-1:0][     SLOTS-1:0]      rd_valid;
    logic [TAGE_TABLES-1:0][     SLOTS-1:0][2:0] rd_ctr;
    logic [TAGE_TABLES-1:0][           1:0]      rd_u;

    for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_fields
      assign rd_tag[t]   = tagged_rd[t][k].tag;
      assign rd_valid[t] = tagged_rd[t][k].slot_valid;
      assign rd_ctr[t]   = tagged_rd[t][k].ctr;
      assign rd_u[t]     = tagged_rd[t][k].u;
    end

    lk_bp_dir_resolve u_resolve (
        .i_clk           (i_clk),
        .i_check         (p1_valid_r[k] && rst_n_r),
        .i_base          (rd_row[k][p1_sel_r[k]]),
        .i_lookup_tag    (p1_tag_r[k]),
        .i_tag           (rd_tag),
        .i_slot_valid    (rd_valid),
        .i_ctr           (rd_ctr),
        .i_u             (rd_u),
        .i_link          (p1_link_r[k]),
        .o_dir           (p1_dir[k]),
        .o_provider_hot  (p1_provider_hot[k]),
        .o_provider_taken(p1_provider_taken[k])
    );
  end

  assign o_p1_dir   = p1_dir;
  assign o_p1_valid = p1_valid_r;

  logic unused_p1;
  assign unused_p1 = ^{p1_provider_hot, p1_provider_taken};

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
  else $error("lk_bp_dir: second lookup in the read cycle of an update");

  a_update_has_room :
  assert property (@(posedge i_clk) disable iff (checks_off) i_upd.valid |-> o_upd_room)
  else $error("lk_bp_dir: update issued without write buffer room");

  a_walk_alone :
  assert property (@(posedge i_clk) disable iff (checks_off)
    i_walk.valid |-> !i_p0.valid && !i_upd.valid && !upd_wr_r)
  else $error("lk_bp_dir: lookup or update during the walk");
`endif

endmodule
