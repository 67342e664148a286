// Path-indexed indirect target table, two copies for two lookups a cycle.
// The index and tag are formed in P0, the row is read in P1 and the tag
// compare is registered into P2. An update needs no read: it is taken in one
// cycle and goes into the write buffer in the next. The reset walk writes rows
// directly.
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
  localparam int WBUF_ENTRIES = 2;
  localparam int WBUF_CNT_W = $clog2(WBUF_ENTRIES) + 1;

  typedef logic [IND_IDX_W-1:0] ind_idx_t;
  typedef logic [IND_TAG_W-1:0] ind_tag_t;

  typedef struct packed {
    logic                valid;
    ind_tag_t            tag;
    logic [TARGET_W-1:0] target;
  } ind_entry_t;

  localparam int ENTRY_W = $bits(ind_entry_t);

  // Index and tag from start bits 28:1 and path history bits 31:22 and 17:0
  function automatic ind_idx_t ind_index(input logic [18:1] start, input logic [17:0] phist_low);
    return start[9:1] ^ start[18:10] ^ phist_low[8:0] ^ phist_low[17:9];
  endfunction

  function automatic ind_tag_t ind_tag(input logic [28:19] start, input logic [31:22] phist_high);
    return start ^ phist_high;
  endfunction

  // Update write, one cycle after the update arrives
  logic       upd_pending_r;
  ind_idx_t   upd_idx_r;
  ind_entry_t upd_entry_r;
  logic       walk_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_pending_r <= 1'b0;
    end else begin
      upd_pending_r <= i_ind_upd.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ind_upd.valid) begin
      upd_idx_r <= ind_index(i_ind_upd.start[18:1], i_ind_upd.phist[17:0]);
      upd_entry_r.valid <= 1'b1;
      upd_entry_r.tag <= ind_tag(i_ind_upd.start[28:19], i_ind_upd.phist[31:22]);
      upd_entry_r.target <= i_ind_upd.target[PC_W-1:1];
    end
  end

  assign walk_write = i_walk.valid && (i_walk.row < WALK_ROW_W'(IND_ROWS));

  // P0 index and tag
  logic     [BLOCKS-1:0]              rd_en;
  ind_idx_t [BLOCKS-1:0]              rd_addr;
  ind_tag_t [BLOCKS-1:0]              p0_tag;
  logic     [BLOCKS-1:0][ENTRY_W-1:0] rd_data;

  for (genvar k = 0; k < BLOCKS; k++) begin : g_p0
    assign rd_en[k]   = i_p0.valid && i_p0.blk_valid[k];
    assign rd_addr[k] = ind_index(i_p0.start[k][18:1], i_p0_snap[k].phist[17:0]);
    assign p0_tag[k]  = ind_tag(i_p0.start[k][28:19], i_p0_snap[k].phist[31:22]);
  end

  logic [WBUF_CNT_W-1:0] wbuf_count;
  logic [   ENTRY_W-1:0] unused_data;

  lk_ram_2copy_wbuf #(
      .DEPTH  (IND_ROWS),
      .WIDTH  (ENTRY_W),
      .ENTRIES(WBUF_ENTRIES)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (rd_en & {BLOCKS{i_rst_n}}),
      .i_rd_addr  (rd_addr),
      .o_rd_data  (rd_data),
      .i_upd_en   (1'b0),
      .i_upd_addr ('0),
      .o_upd_data (unused_data),
      .i_wr_en    (upd_pending_r && i_rst_n),
      .i_wr_addr  (upd_idx_r),
      .i_wr_data  (upd_entry_r),
      .i_fill_en  (walk_write && i_rst_n),
      .i_fill_addr(ind_idx_t'(i_walk.row)),
      .i_fill_data('0),
      .o_count    (wbuf_count)
  );

  // Room for the write of an update taken now, after the one still to come from the last
  assign o_upd_room = (int'(wbuf_count) + int'(upd_pending_r)) < WBUF_ENTRIES;

  // P1 tag compare, registered into P2
  logic        [BLOCKS-1:0] p1_read_r;
  ind_tag_t    [BLOCKS-1:0] p1_tag_r;
  ind_result_t [BLOCKS-1:0] p2_result_r;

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
        ind_entry_t entry;
        entry = rd_data[k];
        p2_result_r[k].hit <= p1_read_r[k] && entry.valid && (entry.tag == p1_tag_r[k]);
        p2_result_r[k].target <= {entry.target, 1'b0};
      end
    end
  end

  assign o_ind = p2_result_r;

  logic unused_inputs;
  assign unused_inputs = ^{unused_data, i_p0.clear_slots, i_p0.pred_valid, i_p0.pred_start, i_p0.pred_upd, i_p0.sel_key, i_p0.sel_upd, i_p0_snap[0].ptr, i_p0_snap[0].fold_idx,
                           i_p0_snap[0].fold_tag, i_p0_snap[0].fold_tag2, i_p0_snap[0].phist[21:18],
                           i_p0_snap[1].ptr, i_p0_snap[1].fold_idx, i_p0_snap[1].fold_tag,
                           i_p0_snap[1].fold_tag2, i_p0_snap[1].phist[21:18], i_p0.start[0][PC_W-1:29],
                           i_p0.start[1][PC_W-1:29], i_p0.start[0][0], i_p0.start[1][0],
                           i_ind_upd.start[PC_W-1:29], i_ind_upd.start[0], i_ind_upd.phist[21:18],
                           i_ind_upd.target[0]};

`ifndef SYNTHESIS
  a_update_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ind_upd.valid |-> o_upd_room)
  else $error("lk_ras_ind_table: update issued without write buffer room");

  a_walk_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk.valid |-> !i_ind_upd.valid && !upd_pending_r && !i_p0.valid)
  else $error("lk_ras_ind_table: update or lookup during the reset walk");

  a_lookup_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p0.valid |-> i_p0.blk_valid inside {2'b01, 2'b11})
  else $error("lk_ras_ind_table: blk_valid %b in P0", i_p0.blk_valid);
`endif

endmodule
