// Instruction cache arrays: eight data banks of four ways and four tag banks.
// Every read of a data bank reads all four ways of one row. A tag row holds
// the tags of a set and the parity of its tags and data. An install writes one
// way of the two banks that hold a line and the whole tag row of its set.
module lk_icache_data
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                                                        i_clk,
    input  logic [    IC_BANKS-1:0]                                     i_rd_en,
    input  logic [    IC_BANKS-1:0][    IC_ROW_W-1:0]                   i_rd_row,
    output logic [    IC_BANKS-1:0][     IC_WAYS-1:0][IC_HALF_BITS-1:0] o_rd_data,
    input  logic [IC_TAG_BANKS-1:0]                                     i_tag_rd_en,
    input  logic [IC_TAG_BANKS-1:0][    IC_ROW_W-1:0]                   i_tag_rd_row,
    output logic [IC_TAG_BANKS-1:0][IC_TAG_RAM_W-1:0]                   o_tag_rd_data,
    input  logic                                                        i_wr_en,
    input  logic [    IC_SET_W-1:0]                                     i_wr_set,
    input  logic [    IC_WAY_W-1:0]                                     i_wr_way,
    input  logic [IC_LINE_BITS-1:0]                                     i_wr_line,
    input  logic [IC_TAG_RAM_W-1:0]                                     i_wr_tag_row
);

  logic [IC_ROW_W-1:0] wr_row;
  logic [         1:0] wr_tag_bank;

  assign wr_row      = i_wr_set[IC_SET_W-1:2];
  assign wr_tag_bank = i_wr_set[1:0];

  // Data banks
  for (genvar b = 0; b < IC_BANKS; b++) begin : g_bank
    logic                bank_wr;
    logic [IC_ROW_W-1:0] bank_addr;

    assign bank_wr   = i_wr_en && (wr_tag_bank == 2'(b >> 1));
    assign bank_addr = bank_wr ? wr_row : i_rd_row[b];

    for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
      logic way_wr;

      assign way_wr = bank_wr && (i_wr_way == IC_WAY_W'(w));

      lk_ram_1p #(
          .DEPTH(IC_BANK_ROWS),
          .WIDTH(IC_HALF_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (i_rd_en[b] || way_wr),
          .i_we   (way_wr),
          .i_addr (bank_addr),
          .i_wdata(i_wr_line[(b%2)*IC_HALF_BITS+:IC_HALF_BITS]),
          .o_rdata(o_rd_data[b][w])
      );
    end
  end

  // Tag banks
  for (genvar t = 0; t < IC_TAG_BANKS; t++) begin : g_tag_bank
    logic tag_wr;

    assign tag_wr = i_wr_en && (wr_tag_bank == 2'(t));

    lk_ram_1p #(
        .DEPTH(IC_BANK_ROWS),
        .WIDTH(IC_TAG_RAM_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_tag_rd_en[t] || tag_wr),
        .i_we   (tag_wr),
        .i_addr (tag_wr ? wr_row : i_tag_rd_row[t]),
        .i_wdata(i_wr_tag_row),
        .o_rdata(o_tag_rd_data[t])
    );
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < IC_BANKS; b++) begin : g_bank_check
    a_no_read_on_write :
    assert property (@(posedge i_clk) i_wr_en && (wr_tag_bank == 2'(b >> 1)) |-> !i_rd_en[b])
    else $error("lk_icache_data: bank %0d read and written in one cycle", b);
  end

  for (genvar t = 0; t < IC_TAG_BANKS; t++) begin : g_tag_check
    a_no_tag_read_on_write :
    assert property (@(posedge i_clk) i_wr_en && (wr_tag_bank == 2'(t)) |-> !i_tag_rd_en[t])
    else $error("lk_icache_data: tag bank %0d read and written in one cycle", t);
  end
`endif

endmodule
