// Recovery entries, one per FTQ block. A redirect reads one entry, so the
// history states sit in a one-read one-write register file, one row per FTQ
// entry with both positions. The read is made in the redirect cycle and its
// data used in the next. Pointers, which every retire reads, and the small
// fields that a recovery rewrites stay in flops.
module lk_hist_rec
  import lk_pkg::*;
  import lk_hist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read in the redirect cycle, entry valid in the next
    input  logic       i_rd_en,
    input  ftq_idx_t   i_rd_idx,
    output rec_entry_t o_rd_entry,

    // Write of both positions of one FTQ entry
    input logic                         i_wr_en,
    input logic       [FTQ_ENTRY_W-1:0] i_wr_entry,
    input logic       [            1:0] i_wr_pos,
    input rec_entry_t [            1:0] i_wr_data,
    input logic       [            1:0] i_wr_alt_ok,
    input path_bits_t                   i_wr_exit_bits[2],

    // Block named by the recovery in progress
    input  logic       i_named_valid,
    input  ftq_idx_t   i_named_idx,
    input  logic       i_named_bits_valid,
    input  path_bits_t i_named_bits,
    output logic       o_named_alt_ok,
    output path_bits_t o_named_exit_bits,

    // Pointer before a retired block
    input  ftq_idx_t                   i_retired_idx,
    output logic     [GHIST_PTR_W-1:0] o_retired_ptr
);

  localparam int ENTRY_W = $bits(rec_entry_t);

  logic       [GHIST_PTR_W-1:0] ptr_r     [FTQ_ENTRIES][2];
  path_bits_t                   bits_r    [FTQ_ENTRIES][2];
  logic                         alt_ok_r  [FTQ_ENTRIES][2];
  logic                         rd_pos_r;

  logic       [  2*ENTRY_W-1:0] ram_mask;
  rec_entry_t [            1:0] ram_rdata;

  // States
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      ram_mask[p*ENTRY_W+:ENTRY_W] = {ENTRY_W{i_wr_pos[p]}};
    end
  end

  lk_rf_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH(2 * ENTRY_W)
  ) u_states (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_idx.entry),
      .o_rd_data(ram_rdata),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_entry),
      .i_wr_mask(ram_mask),
      .i_wr_data(i_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_pos_r <= i_rd_idx.pos;
  end

  assign o_rd_entry = ram_rdata[rd_pos_r];

  // Flop fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) begin
        for (int p = 0; p < 2; p++) begin
          ptr_r[e][p]    <= '0;
          bits_r[e][p]   <= '0;
          alt_ok_r[e][p] <= 1'b0;
        end
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (i_wr_en && i_wr_pos[p]) begin
          ptr_r[i_wr_entry][p]    <= i_wr_data[p].prior.snap.ptr;
          bits_r[i_wr_entry][p]   <= i_wr_exit_bits[p];
          alt_ok_r[i_wr_entry][p] <= i_wr_alt_ok[p];
        end
      end

      // A redirect may change the block's slots, so its cut is not taken again
      if (i_named_valid) begin
        alt_ok_r[i_named_idx.entry][i_named_idx.pos] <= 1'b0;
        if (i_named_bits_valid) bits_r[i_named_idx.entry][i_named_idx.pos] <= i_named_bits;
      end
    end
  end

  assign o_named_alt_ok    = alt_ok_r[i_named_idx.entry][i_named_idx.pos];
  assign o_named_exit_bits = bits_r[i_named_idx.entry][i_named_idx.pos];
  assign o_retired_ptr     = ptr_r[i_retired_idx.entry][i_retired_idx.pos];

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_named_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      (i_named_valid && i_wr_en) |-> !(i_wr_entry == i_named_idx.entry && i_wr_pos[i_named_idx.pos]))
  else $error("lk_hist_rec: entry written in the cycle its recovery reads it");
`endif

endmodule
