// Indirect target table, two ways in 256 sets, two copies for two lookups a cycle.
// The set and tag come from the block start, the snapshot's indirect path history
// and the hash of the block before, formed in P0. The row is read in P1 and the
// way compare is registered into P2. An update reads its set through copy 1 in
// the cycle it starts and writes one way back through the write buffer in the
// next. The reset walk writes rows directly.
module lk_ras_ind_table
  import lk_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  p0_lookup_t        i_p0,
    input  hist_snap_t  [1:0] i_p0_snap,
    output ind_result_t [1:0] o_ind,
    input  ind_update_t       i_ind_upd,
    output logic              o_upd_room,
    input  walk_t             i_walk
);

  localparam int BLOCKS = 2;
  localparam int TARGET_W = PC_W - 1;
  localparam int PATH_W = IPATH_W + 1;
  localparam int WBUF_ENTRIES = 2;
  localparam int WBUF_CNT_W = $clog2(WBUF_ENTRIES) + 1;

  typedef logic [IND_SET_W-1:0] ind_set_t;
  typedef logic [IND_TAG_W-1:0] ind_tag_t;
  typedef logic [PATH_W-1:0] ind_path_t;

  typedef struct packed {
    logic                valid;
    ind_tag_t            tag;
    logic [TARGET_W-1:0] target;
  } ind_entry_t;

  typedef struct packed {
    logic                      victim;
    ind_entry_t [IND_WAYS-1:0] ways;
  } ind_row_t;

  localparam int ROW_W = $bits(ind_row_t);

  // Path of a lookup: the snapshot's history with the block before shifted in
  function automatic ind_path_t ind_path(input logic [IPATH_W-1:0] ipath, input ind_link_t link);
    return {ipath, 1'b0} ^ PATH_W'(link);
  endfunction

  function automatic ind_set_t ind_set(input logic [16:1] start, input ind_path_t path);
    return start[8:1] ^ start[16:9] ^ path[7:0] ^ path[15:8] ^ IND_SET_W'(path[20:16]);
  endfunction

  function automatic ind_tag_t ind_tag(input logic [26:17] start, input ind_path_t path);
    return start ^ path[9:0] ^ path[19:10] ^ IND_TAG_W'(path[20]);
  endfunction

  // Update: set read in the first cycle, one way written in the second
  ind_path_t                upd_path;
  logic                     upd_pending_r;
  ind_set_t                 upd_set_r;
  ind_tag_t                 upd_tag_r;
  logic      [TARGET_W-1:0] upd_target_r;
  ind_row_t                 upd_row;
  ind_row_t                 wr_row;
  logic      [IND_WAYS-1:0] upd_same;
  logic      [IND_WAYS-1:0] upd_free;
  logic                     upd_way;
  logic                     walk_write;

  assign upd_path = ind_path(i_ind_upd.ipath, i_ind_upd.link);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_pending_r <= 1'b0;
    end else begin
      upd_pending_r <= i_ind_upd.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ind_upd.valid) begin
      upd_set_r    <= ind_set(i_ind_upd.start[16:1], upd_path);
      upd_tag_r    <= ind_tag(i_ind_upd.start[26:17], upd_path);
      upd_target_r <= i_ind_upd.target[PC_W-1:1];
    end
  end

  // The way holding the tag, else the lowest invalid way, else the victim
  always_comb begin
    for (int w = 0; w < IND_WAYS; w++) begin
      upd_same[w] = upd_row.ways[w].valid && (upd_row.ways[w].tag == upd_tag_r);
      upd_free[w] = !upd_row.ways[w].valid;
    end
    if (upd_same != '0) upd_way = upd_same[1];
    else if (upd_free != '0) upd_way = !upd_free[0];
    else upd_way = upd_row.victim;

    wr_row = upd_row;
    wr_row.ways[upd_way].valid = 1'b1;
    wr_row.ways[upd_way].tag = upd_tag_r;
    wr_row.ways[upd_way].target = upd_target_r;
    wr_row.victim = !upd_way;
  end

  assign walk_write = i_walk.valid && (i_walk.row < WALK_ROW_W'(IND_SETS));

  // P0 set and tag
  ind_link_t [BLOCKS-1:0]            p0_link;
  ind_path_t [BLOCKS-1:0]            p0_path;
  logic      [BLOCKS-1:0]            rd_en;
  ind_set_t  [BLOCKS-1:0]            rd_addr;
  ind_tag_t  [BLOCKS-1:0]            p0_tag;
  logic      [BLOCKS-1:0][ROW_W-1:0] rd_data;

  assign p0_link[0] = ind_link_of(i_p0.pred_valid, i_p0.pred_start[16:1]);
  assign p0_link[1] = ind_link_of(1'b1, i_p0.start[0][16:1]);

  for (genvar k = 0; k < BLOCKS; k++) begin : g_p0
    assign p0_path[k] = ind_path(i_p0_snap[k].ipath, p0_link[k]);
    assign rd_en[k]   = i_p0.valid && i_p0.blk_valid[k];
    assign rd_addr[k] = ind_set(i_p0.start[k][16:1], p0_path[k]);
    assign p0_tag[k]  = ind_tag(i_p0.start[k][26:17], p0_path[k]);
  end

  logic [WBUF_CNT_W-1:0] wbuf_count;

  lk_ram_2copy_wbuf #(
      .DEPTH  (IND_SETS),
      .WIDTH  (ROW_W),
      .ENTRIES(WBUF_ENTRIES)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (rd_en),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .i_upd_en   (i_ind_upd.valid),
      .i_upd_addr (ind_set(i_ind_upd.start[16:1], upd_path)),
      .o_upd_data (upd_row),
      .i_wr_en    (upd_pending_r),
      .i_wr_addr  (upd_set_r),
      .i_wr_data  (wr_row),
      .i_fill_en  (walk_write),
      .i_fill_addr(ind_set_t'(i_walk.row)),
      .i_fill_data('0),
      .o_count    (wbuf_count)
  );

  // Room for the write of an update taken now, after the one still to come from the last
  assign o_upd_room = (int'(wbuf_count) + int'(upd_pending_r)) < WBUF_ENTRIES;

  // P1 way compare, registered into P2
  logic        [BLOCKS-1:0] p1_read_r;
  ind_tag_t    [BLOCKS-1:0] p1_tag_r;
  ind_row_t    [BLOCKS-1:0] p1_row;
  ind_result_t [BLOCKS-1:0] p2_result_r;

  assign p1_row = rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_read_r <= '0;
    end else begin
      p1_read_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_tag_r <= p0_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_result_r <= '0;
    end else begin
      for (int k = 0; k < BLOCKS; k++) begin
        logic [IND_WAYS-1:0] match;
        for (int w = 0; w < IND_WAYS; w++) begin
          match[w] = p1_row[k].ways[w].valid && (p1_row[k].ways[w].tag == p1_tag_r[k]);
        end
        p2_result_r[k].hit <= p1_read_r[k] && (match != '0);
        p2_result_r[k].target <= {
          match[0] ? p1_row[k].ways[0].target : p1_row[k].ways[1].target, 1'b0
        };
      end
    end
  end

  assign o_ind = p2_result_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_p0.clear_slots, i_p0.pred_upd, i_p0.sel_key, i_p0.sel_upd,
                           i_p0.pred_start[PC_W-1:17], i_p0.pred_start[0], i_p0_snap[0].ptr,
                           i_p0_snap[0].fold_idx, i_p0_snap[0].fold_tag, i_p0_snap[0].fold_tag2,
                           i_p0_snap[0].phist, i_p0_snap[1].ptr, i_p0_snap[1].fold_idx,
                           i_p0_snap[1].fold_tag, i_p0_snap[1].fold_tag2, i_p0_snap[1].phist,
                           i_p0.start[0][PC_W-1:27], i_p0.start[1][PC_W-1:27], i_p0.start[0][0],
                           i_p0.start[1][0], i_ind_upd.start[PC_W-1:27], i_ind_upd.start[0],
                           i_ind_upd.target[0], p1_row[0].victim, p1_row[1].victim};

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_update_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_ind_upd.valid |-> o_upd_room)
  else $error("lk_ras_ind_table: update issued without write buffer room");

  a_update_beside_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_ind_upd.valid |-> !rd_en[1])
  else $error("lk_ras_ind_table: update read beside a second lookup");

  a_walk_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_walk.valid |-> !i_ind_upd.valid && !upd_pending_r && !i_p0.valid)
  else $error("lk_ras_ind_table: update or lookup during the reset walk");

  a_lookup_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_p0.valid |-> i_p0.blk_valid inside {2'b01, 2'b11})
  else $error("lk_ras_ind_table: blk_valid %b in P0", i_p0.blk_valid);

  a_tag_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) upd_pending_r |-> !(&upd_same))
  else $error("lk_ras_ind_table: one tag held in both ways of set %0d", upd_set_r);
`endif

endmodule
