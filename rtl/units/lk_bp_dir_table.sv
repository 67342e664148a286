// One tagged table: two RAM copies behind a merging write buffer, with the same drain order, copy
// swap and read bypass as lk_ram_2copy_wbuf. A lookup address comes in an early part and a late
// part (the folded history), and the late part is XORed on after the address select, so it passes
// a single gate on its way to the macros. Each copy splits its depth over two macro rows. A
// lookup reads both rows and a registered row bit picks one, so the enables never wait for the
// address.
module lk_bp_dir_table #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 32,
    parameter int MACRO_CHARGE_BITS = 1024,
    parameter int ENTRIES = 4
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Lookups, one per copy, at address i_rd_early ^ i_rd_late
    input  logic [              1:0]                    i_rd_en,
    input  logic [              1:0][$clog2(DEPTH)-1:0] i_rd_early,
    input  logic [              1:0][$clog2(DEPTH)-1:0] i_rd_late,
    output logic [              1:0][        WIDTH-1:0] o_rd_data,
    // Update read through copy 1, in a cycle without a lookup on it
    input  logic                                        i_upd_en,
    input  logic [$clog2(DEPTH)-1:0]                    i_upd_addr,
    output logic [        WIDTH-1:0]                    o_upd_data,
    // Update write-back
    input  logic                                        i_wr_en,
    input  logic [$clog2(DEPTH)-1:0]                    i_wr_addr,
    input  logic [        WIDTH-1:0]                    i_wr_data,
    // Reset walk
    input  logic                                        i_fill_en,
    input  logic [$clog2(DEPTH)-1:0]                    i_fill_addr,
    input  logic [        WIDTH-1:0]                    i_fill_data,
    output logic [$clog2(ENTRIES):0]                    o_count
);

  localparam int COPIES = 2;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(ENTRIES) + 1;
  localparam int ROWS = 2;
  localparam int ROW_DEPTH = DEPTH / ROWS;
  localparam int ROW_ADDR_W = ADDR_W - 1;

  if (DEPTH != ROWS * ROW_DEPTH) begin : g_bad_depth
    $error("lk_bp_dir_table needs an even DEPTH");
  end

  logic [COPIES-1:0][ADDR_W-1:0] rd_addr;

  assign rd_addr = i_rd_early ^ i_rd_late;

  // An entry is valid while a copy still waits for its row
  logic [ENTRIES-1:0]             valid;
  logic [ENTRIES-1:0][COPIES-1:0] dirty_r;
  logic [ENTRIES-1:0][ADDR_W-1:0] addr_r;
  logic [ENTRIES-1:0][ WIDTH-1:0] data_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) valid[e] = dirty_r[e] != '0;
  end

  // RAM reads per copy. Copy 0 is the one that lookups keep busy, so a lone lookup 0 takes copy 1
  // whenever copy 0 has a row to write.
  logic              copy0_waiting;
  logic              swap;
  logic [COPIES-1:0] ram_rd;

  always_comb begin
    copy0_waiting = 1'b0;
    for (int e = 0; e < ENTRIES; e++) copy0_waiting |= dirty_r[e][0];
  end

  assign swap      = copy0_waiting && (i_rd_en == 2'b01) && !i_upd_en;
  assign ram_rd[0] = i_rd_en[0] && !swap;
  assign ram_rd[1] = i_rd_en[1] || i_upd_en || swap;

  // Drain of the lowest entry still to be written to each copy not read in this cycle
  logic [COPIES-1:0][ENTRIES-1:0] drain_first;
  logic [COPIES-1:0]              drain;
  logic [COPIES-1:0][ ADDR_W-1:0] drain_addr;
  logic [COPIES-1:0][  WIDTH-1:0] drain_data;

  always_comb begin
    for (int k = 0; k < COPIES; k++) begin
      logic [ENTRIES-1:0] waiting;
      for (int e = 0; e < ENTRIES; e++) waiting[e] = dirty_r[e][k];
      drain_first[k] = waiting & (~waiting + ENTRIES'(1));
      drain[k] = (waiting != '0) && !ram_rd[k] && !i_fill_en;
      drain_addr[k] = '0;
      drain_data[k] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        drain_addr[k] = drain_addr[k] | (addr_r[e] & {ADDR_W{drain_first[k][e]}});
        drain_data[k] = drain_data[k] | (data_r[e] & {WIDTH{drain_first[k][e]}});
      end
    end
  end

  // Write: merge into the entry of its row, else take the lowest free entry. A merge into an entry
  // that a copy drains in this cycle sends the new row to that copy again.
  logic [ENTRIES-1:0] same;
  logic [ENTRIES-1:0] free_first;
  logic [ENTRIES-1:0] place;
  logic               merge;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) same[e] = valid[e] && (addr_r[e] == i_wr_addr);
  end

  assign merge      = |same;
  assign free_first = ~valid & (valid + ENTRIES'(1));
  assign place      = {ENTRIES{i_wr_en}} & (merge ? same : free_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dirty_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        for (int k = 0; k < COPIES; k++) begin
          if (drain[k] && drain_first[k][e]) dirty_r[e][k] <= 1'b0;
        end
        if (place[e]) dirty_r[e] <= '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (place[e]) begin
        addr_r[e] <= i_wr_addr;
        data_r[e] <= i_wr_data;
      end
    end
  end

  always_comb begin
    o_count = '0;
    for (int e = 0; e < ENTRIES; e++) o_count = o_count + CNT_W'(valid[e]);
  end

  // RAM addresses. The select runs on the early parts alone, and the late part of the lookup
  // that a copy serves goes on last.
  logic [COPIES-1:0]             we;
  logic [COPIES-1:0][ADDR_W-1:0] early_addr;
  logic [COPIES-1:0][ADDR_W-1:0] late_addr;
  logic [COPIES-1:0][ADDR_W-1:0] ram_addr;

  always_comb begin
    for (int k = 0; k < COPIES; k++) we[k] = drain[k] || i_fill_en;

    early_addr[0] = i_fill_en ? i_fill_addr : (drain[0] ? drain_addr[0] : i_rd_early[0]);
    late_addr[0]  = (i_fill_en || drain[0]) ? '0 : i_rd_late[0];

    early_addr[1] = i_rd_early[1];
    late_addr[1]  = i_rd_late[1];
    if (swap) begin
      early_addr[1] = i_rd_early[0];
      late_addr[1]  = i_rd_late[0];
    end
    if (i_fill_en || drain[1] || i_upd_en) begin
      late_addr[1]  = '0;
      early_addr[1] = i_fill_en ? i_fill_addr : (drain[1] ? drain_addr[1] : i_upd_addr);
    end

    ram_addr = early_addr ^ late_addr;
  end

  // RAM copies, each of two rows
  logic [COPIES-1:0][WIDTH-1:0] ram_data;

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    logic                       read;
    logic                       read_row_r;
    logic [ROWS-1:0]            row_en;
    logic [ROWS-1:0][WIDTH-1:0] row_data;

    assign read = ram_rd[k] && !we[k];

    // A write addresses its row on the early part, where the late part is zero
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_en[r] = read || (we[k] && (early_addr[k][ADDR_W-1] == 1'(r)));

      lk_ram_1p #(
          .DEPTH(ROW_DEPTH),
          .WIDTH(WIDTH),
          .MACRO_CHARGE_BITS(MACRO_CHARGE_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (row_en[r]),
          .i_we   (we[k]),
          .i_addr (ram_addr[k][ROW_ADDR_W-1:0]),
          .i_wdata(i_fill_en ? i_fill_data : drain_data[k]),
          .o_rdata(row_data[r])
      );
    end

    always_ff @(posedge i_clk) begin
      if (read) read_row_r <= ram_addr[k][ADDR_W-1];
    end

    assign ram_data[k] = row_data[read_row_r];
  end

  // Read bypass. The compares run on registered addresses beside the RAM access, so only the last
  // select sits after the RAM data.
  localparam int READS = COPIES + 1;

  logic                         swap_r;
  logic [READS-1:0][ADDR_W-1:0] rd_addr_r;
  logic [READS-1:0][ WIDTH-1:0] rd_ram;
  logic [READS-1:0][ WIDTH-1:0] rd_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_r <= 1'b0;
    end else begin
      swap_r <= swap;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < COPIES; k++) begin
      if (i_rd_en[k]) rd_addr_r[k] <= rd_addr[k];
    end
    if (i_upd_en) rd_addr_r[COPIES] <= i_upd_addr;
  end

  assign rd_ram = {ram_data[1], ram_data[1], swap_r ? ram_data[1] : ram_data[0]};

  always_comb begin
    for (int r = 0; r < READS; r++) begin
      logic [ENTRIES-1:0] hit;
      logic [  WIDTH-1:0] hit_data;
      hit_data = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        hit[e]   = valid[e] && (addr_r[e] == rd_addr_r[r]);
        hit_data = hit_data | (data_r[e] & {WIDTH{hit[e]}});
      end
      rd_out[r] = (hit != '0) ? hit_data : rd_ram[r];
    end
  end

  assign o_rd_data  = rd_out[COPIES-1:0];
  assign o_upd_data = rd_out[COPIES];

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_wr_en |-> (merge || (valid != '1)))
  else $error("lk_bp_dir_table: write with the buffer full");

  a_rows_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $onehot0(same))
  else $error("lk_bp_dir_table: one row buffered twice");

  a_update_read_copy_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_upd_en |-> !i_rd_en[1])
  else $error("lk_bp_dir_table: update read through copy 1 beside a lookup on it");

  a_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_fill_en |-> (valid == '0) && !i_wr_en && !i_upd_en && (i_rd_en == '0))
  else $error("lk_bp_dir_table: fill beside a read, a write or a buffered row");

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_wr_en |-> !$isunknown(
      i_wr_addr
  ))
  else $error("lk_bp_dir_table: write to an unknown row");

  // Every read returns the last row written to its address in or before its cycle. The expected
  // row comes from a table of every write and fill kept beside the buffer, so a write that the
  // buffer loses or a stale bypass shows as a mismatch on the next read of that row.
  logic [WIDTH-1:0]             written        [DEPTH];
  logic [DEPTH-1:0]             written_known;
  logic [READS-1:0]             expect_known_r;
  logic [READS-1:0][ WIDTH-1:0] expect_r;
  logic [READS-1:0]             read_en;
  logic [READS-1:0][ADDR_W-1:0] read_addr;

  assign read_en   = {i_upd_en, i_rd_en};
  assign read_addr = {i_upd_addr, rd_addr};

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < READS; r++) begin
      expect_known_r[r] <= 1'b0;
      if (i_rst_n && read_en[r]) begin
        if (i_wr_en && (i_wr_addr == read_addr[r])) begin
          expect_known_r[r] <= 1'b1;
          expect_r[r] <= i_wr_data;
        end else if (written_known[read_addr[r]]) begin
          expect_known_r[r] <= 1'b1;
          expect_r[r] <= written[read_addr[r]];
        end
      end
    end
    if (!i_rst_n) begin
      written_known <= '0;
    end else begin
      if (i_fill_en) begin
        written_known[i_fill_addr] <= 1'b1;
        written[i_fill_addr] <= i_fill_data;
      end
      if (i_wr_en) begin
        written_known[i_wr_addr] <= 1'b1;
        written[i_wr_addr] <= i_wr_data;
      end
    end
  end

  for (genvar r = 0; r < READS; r++) begin : g_check
    a_read_newest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
        expect_known_r[r] |-> (rd_out[r] == expect_r[r]))
    else $error("lk_bp_dir_table: read %0d of row %0d returned a stale row", r, rd_addr_r[r]);
  end

  c_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_wr_en && merge);

  c_swap_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) swap && drain[0]);
`endif

endmodule
