// FTQ fields that only retire and redirect recovery read, in one-read one-write
// register files. A row holds an entry's pair. The retire files are split by
// entry parity, so the two entries that can move in one cycle are read from
// different banks in the cycle before they move. The recovery file is read in
// the redirect cycle for the block that lk_hist looks at one cycle later.
module lk_ftq_store
  import lk_pkg::*;
  import lk_ftq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_read_en,

    // P2 write and the placeholder of a faulting restart
    input logic                        i_late_write,
    input logic      [FTQ_ENTRY_W-1:0] i_late_entry,
    input logic      [            1:0] i_late_mask,
    input ftq_late_t [            1:0] i_late_data,

    // Actual slots from align, and whether each block already has some since its P2 write
    input align_actual_t [1:0] i_actual,
    input logic          [1:0] i_actual_seen,

    // Retire: the entry of the next cycle's first block to move, and the entry after it
    input  logic        [FTQ_ENTRY_W-1:0]      i_retire_entry,
    output ftq_late_t   [            1:0][1:0] o_late,
    output ftq_actual_t [            1:0][1:0] o_actual,

    // Recovery: the block a redirect names, seen one cycle later
    input  logic     [FTQ_ENTRY_W-1:0] i_rec_entry,
    output ftq_rec_t [            1:0] o_rec
);

  localparam int BANK_ROWS = FTQ_ENTRIES / 2;
  localparam int ROW_W = FTQ_ENTRY_W - 1;
  localparam int LATE_W = $bits(ftq_late_t);
  localparam int ACTUAL_W = $bits(ftq_actual_t);
  localparam int REC_W = $bits(ftq_rec_t);

  typedef logic [ROW_W-1:0] row_t;

  // Align writes, composed per bank
  ftq_actual_t [            1:0]                               actual_data;
  logic        [            1:0][  ACTUAL_W-1:0]               actual_mask;
  logic        [            1:0][     REC_W-1:0]               actual_rec_mask;
  logic        [            1:0]                               bank_write;
  row_t        [            1:0]                               bank_row;
  ftq_actual_t [            1:0][           1:0]               bank_data;
  logic        [            1:0][           1:0][ACTUAL_W-1:0] bank_mask;
  logic        [      SLOTS-1:0]                               known_mask;
  logic        [      SLOTS-1:0][    SLOT_W-1:0]               type_mask;
  logic        [      SLOTS-1:0][NEAR_OFF_W-1:0]               offset_mask;

  // Recovery file write and the bypass of a write to the row being read
  logic                                                        rec_write;
  logic        [FTQ_ENTRY_W-1:0]                               rec_row;
  ftq_rec_t    [            1:0]                               rec_data;
  logic        [            1:0][     REC_W-1:0]               rec_mask;
  logic        [    2*REC_W-1:0]                               rec_read;
  logic                                                        bypass_r;
  logic        [    2*REC_W-1:0]                               bypass_data_r;
  logic        [    2*REC_W-1:0]                               bypass_mask_r;

  // Retire reads
  row_t                                                        retire_second;
  row_t        [            1:0]                               read_row;

  // A second report for a block adds its known slots to the first one's, and
  // types and offsets of slots it does not know keep their contents
  always_comb begin
    known_mask  = '0;
    type_mask   = '0;
    offset_mask = '0;
    for (int k = 0; k < 2; k++) begin
      actual_data[k].known       = i_actual[k].known;
      actual_data[k].types       = i_actual[k].types;
      actual_data[k].offsets     = i_actual[k].offsets;
      actual_data[k].long_valid  = i_actual[k].long_valid;
      actual_data[k].long_target = i_actual[k].long_target;
      actual_data[k].long_slot   = i_actual[k].long_slot;

      for (int i = 0; i < SLOTS; i++) begin
        type_mask[i]   = {SLOT_W{i_actual[k].known[i]}};
        offset_mask[i] = {NEAR_OFF_W{i_actual[k].known[i]}};
      end
      known_mask = i_actual_seen[k] ? i_actual[k].known : '1;
      actual_mask[k] = {known_mask, type_mask, offset_mask, {(1 + PC_W + SLOT_W) {1'b1}}};
      actual_rec_mask[k] = {known_mask, type_mask};
    end
  end

  // Both blocks of a fetched pair share an entry, so each bank sees one row a cycle
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_write[b] = 1'b0;
      bank_row[b]   = '0;
      bank_data[b]  = '0;
      bank_mask[b]  = '0;
      for (int k = 1; k >= 0; k--) begin
        if (i_actual[k].valid && (i_actual[k].ftq.entry[0] == 1'(b))) begin
          bank_write[b] = 1'b1;
          bank_row[b] = i_actual[k].ftq.entry[FTQ_ENTRY_W-1:1];
          bank_data[b][i_actual[k].ftq.pos] = actual_data[k];
          bank_mask[b][i_actual[k].ftq.pos] = actual_mask[k];
        end
      end
    end
  end

  always_comb begin
    rec_write = i_actual[0].valid || i_actual[1].valid;
    rec_row   = i_actual[0].valid ? i_actual[0].ftq.entry : i_actual[1].ftq.entry;
    rec_data  = '0;
    rec_mask  = '0;
    for (int k = 0; k < 2; k++) begin
      if (i_actual[k].valid) begin
        rec_data[i_actual[k].ftq.pos].known = actual_data[k].known;
        rec_data[i_actual[k].ftq.pos].types = actual_data[k].types;
        rec_mask[i_actual[k].ftq.pos] = actual_rec_mask[k];
      end
    end
  end

  // Retire banks: entry e lives in bank e[0], row e[4:1]. The entry after the
  // first one is in the other bank.
  assign retire_second = i_retire_entry[FTQ_ENTRY_W-1:1] + row_t'(i_retire_entry[0]);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign read_row[b] = (i_retire_entry[0] == 1'(b)) ? i_retire_entry[FTQ_ENTRY_W-1:1] :
        retire_second;

    lk_rf_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(2 * LATE_W)
    ) u_late (
        .i_clk    (i_clk),
        .i_rd_en  (i_read_en),
        .i_rd_addr(read_row[b]),
        .o_rd_data(o_late[b]),
        .i_wr_en  (i_late_write && (i_late_entry[0] == 1'(b))),
        .i_wr_addr(i_late_entry[FTQ_ENTRY_W-1:1]),
        .i_wr_mask({{LATE_W{i_late_mask[1]}}, {LATE_W{i_late_mask[0]}}}),
        .i_wr_data(i_late_data)
    );

    lk_rf_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(2 * ACTUAL_W)
    ) u_actual (
        .i_clk    (i_clk),
        .i_rd_en  (i_read_en),
        .i_rd_addr(read_row[b]),
        .o_rd_data(o_actual[b]),
        .i_wr_en  (bank_write[b]),
        .i_wr_addr(bank_row[b]),
        .i_wr_mask(bank_mask[b]),
        .i_wr_data(bank_data[b])
    );
  end

  // Recovery file, one row per entry
  lk_rf_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH(2 * REC_W)
  ) u_rec (
      .i_clk    (i_clk),
      .i_rd_en  (i_read_en),
      .i_rd_addr(i_rec_entry),
      .o_rd_data(rec_read),
      .i_wr_en  (rec_write),
      .i_wr_addr(rec_row),
      .i_wr_mask(rec_mask),
      .i_wr_data(rec_data)
  );

  // The file returns the old row when align writes the row being read, and
  // recovery needs the new one: the write is kept and merged in the next cycle
  always_ff @(posedge i_clk) begin
    bypass_r      <= i_rst_n && rec_write && (rec_row == i_rec_entry);
    bypass_data_r <= rec_data;
    bypass_mask_r <= rec_mask;
  end

  assign o_rec = bypass_r ? (rec_read & ~bypass_mask_r) | (bypass_data_r & bypass_mask_r) :
      rec_read;

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_actual_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) (i_actual[0].valid && i_actual[1].valid) |->
      (i_actual[0].ftq.entry == i_actual[1].ftq.entry) &&
      (i_actual[0].ftq.pos != i_actual[1].ftq.pos))
  else $error("lk_ftq_store: align wrote blocks of two entries in one cycle");
`endif

endmodule
