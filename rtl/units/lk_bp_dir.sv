// Direction tables: base counters per slot
//
// The base table holds a two-bit counter for each slot of 4,096 block entries, four entries to a
// RAM row, with one RAM copy per lookup. P0 presents the row address, P1 picks the entry out of
// the row, and the counters are registered onto o_ctr for P2. An update reads its row in one
// cycle and writes the stepped counters back to both copies in the next.
module lk_bp_dir
  import lk_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  p0_lookup_t                        i_p0,
    input  hist_snap_t                        i_p0_snap,
    output logic        [1:0][SLOTS-1:0][1:0] o_ctr,
    input  dir_update_t                       i_upd,
    input  walk_t                             i_walk
);

  localparam int LOOKUPS = 2;
  localparam int BASE_IDX_W = BASE_ROW_W + $clog2(BASE_PER_ROW);
  localparam int ENTRY_SEL_W = $clog2(BASE_PER_ROW);
  localparam int ENTRY_W = 2 * SLOTS;
  localparam int ROW_W = BASE_PER_ROW * ENTRY_W;
  localparam logic [1:0] CTR_RESET = 2'b01;
  localparam logic [1:0] CTR_MAX = 2'b11;

  typedef logic [SLOTS-1:0][1:0] entry_t;
  typedef entry_t [BASE_PER_ROW-1:0] row_t;

  function automatic logic [BASE_IDX_W-1:0] base_index(input logic [24:1] start);
    return start[12:1] ^ start[24:13];
  endfunction

  // Inputs outside the base index
  logic unused_inputs;
  assign unused_inputs = ^{i_p0_snap, i_p0.clear_slots, i_p0.start[0][PC_W-1:25],
                           i_p0.start[0][0], i_p0.start[1][PC_W-1:25], i_p0.start[1][0],
                           i_upd.start[PC_W-1:25], i_upd.start[0]};

  // P0 row addresses
  logic [   LOOKUPS-1:0]                 lookup_en;
  logic [   LOOKUPS-1:0][BASE_IDX_W-1:0] lookup_idx;
  logic [BASE_IDX_W-1:0]                 upd_idx;
  logic [   LOOKUPS-1:0]                 rd_en;
  logic [   LOOKUPS-1:0][BASE_ROW_W-1:0] rd_addr;

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_p0
    assign lookup_en[k]  = i_p0.valid && i_p0.blk_valid[k];
    assign lookup_idx[k] = base_index(i_p0.start[k][24:1]);
  end

  // An update borrows copy 0 for its row read, in a cycle without lookups
  assign upd_idx = base_index(i_upd.start[24:1]);
  assign rd_en[0] = lookup_en[0] || i_upd.valid;
  assign rd_en[1] = lookup_en[1];
  assign rd_addr[0] = i_upd.valid ? upd_idx[BASE_IDX_W-1:ENTRY_SEL_W]
                                  : lookup_idx[0][BASE_IDX_W-1:ENTRY_SEL_W];
  assign rd_addr[1] = lookup_idx[1][BASE_IDX_W-1:ENTRY_SEL_W];

  // P0 to P1 registers
  logic [LOOKUPS-1:0]                  p1_valid_r;
  logic [LOOKUPS-1:0][ENTRY_SEL_W-1:0] p1_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= '0;
    end else begin
      p1_valid_r <= lookup_en;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LOOKUPS; k++) begin
      if (lookup_en[k]) begin
        p1_sel_r[k] <= lookup_idx[k][ENTRY_SEL_W-1:0];
      end
    end
  end

  // Update read to write registers
  logic                   upd_wr_r;
  logic [ BASE_ROW_W-1:0] upd_row_r;
  logic [ENTRY_SEL_W-1:0] upd_sel_r;
  logic [      SLOTS-1:0] upd_cond_r;
  logic [      SLOTS-1:0] upd_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_wr_r <= 1'b0;
    end else begin
      upd_wr_r <= i_upd.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd.valid) begin
      upd_row_r   <= upd_idx[BASE_IDX_W-1:ENTRY_SEL_W];
      upd_sel_r   <= upd_idx[ENTRY_SEL_W-1:0];
      upd_cond_r  <= i_upd.cond;
      upd_taken_r <= i_upd.taken;
    end
  end

  // Base table
  logic                             wr_en;
  logic [BASE_ROW_W-1:0]            wr_addr;
  row_t                             wr_row;
  logic [   LOOKUPS-1:0][ROW_W-1:0] rd_data;
  row_t [   LOOKUPS-1:0]            rd_row;
  row_t                             upd_row;
  row_t                             walk_row;

  lk_ram_2copy #(
      .DEPTH(BASE_ROWS),
      .WIDTH(ROW_W)
  ) u_base (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_row),
      .o_rd_data(rd_data)
  );

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_rd_row
    assign rd_row[k] = row_t'(rd_data[k]);
  end

  // Counter step on the row read by the update
  always_comb begin
    upd_row = rd_row[0];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (upd_cond_r[slot]) begin
        if (upd_taken_r[slot] && upd_row[upd_sel_r][slot] != CTR_MAX) begin
          upd_row[upd_sel_r][slot] = upd_row[upd_sel_r][slot] + 2'd1;
        end else if (!upd_taken_r[slot] && upd_row[upd_sel_r][slot] != '0) begin
          upd_row[upd_sel_r][slot] = upd_row[upd_sel_r][slot] - 2'd1;
        end
      end
    end
  end

  assign walk_row = {(ROW_W / 2) {CTR_RESET}};
  assign wr_en    = i_walk.valid || upd_wr_r;
  assign wr_addr  = i_walk.valid ? i_walk.row : upd_row_r;
  assign wr_row   = i_walk.valid ? walk_row : upd_row;

  // P1 entry select into the P2 register
  logic [LOOKUPS-1:0][SLOTS-1:0][1:0] base_ctr_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LOOKUPS; k++) begin
      if (p1_valid_r[k]) begin
        base_ctr_r[k] <= rd_row[k][p1_sel_r[k]];
      end
    end
  end

  // Provider select
  // The four tagged tables are read beside the base table, and per slot the longest one that hits
  // provides the counter here. Without them the base counters are the prediction.
  assign o_ctr = base_ctr_r;

`ifndef SYNTHESIS
  a_no_lookup_in_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_upd.valid || upd_wr_r) |-> !i_p0.valid)
  else $error("lk_bp_dir: lookup during an update");

  a_no_update_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_wr_r |-> !i_upd.valid)
  else $error("lk_bp_dir: update in the write cycle of the previous one");

  a_walk_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk.valid |-> !i_p0.valid && !i_upd.valid && !upd_wr_r)
  else $error("lk_bp_dir: lookup or update during the walk");
`endif

endmodule
