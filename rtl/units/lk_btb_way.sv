// One way of the target array: two RAM copies behind a small write buffer
//
// Each copy is split by row over four 256-set macros, and the buffer drains a write to each copy
// in a cycle in which that copy is not read, the same as lk_ram_2copy_wbuf. The lookup addresses
// arrive late in the cycle, so every select of the address and row enables is formed from the
// other inputs and a lookup address passes a single AND-OR on its way to the macros.
module lk_btb_way #(
    parameter int DEPTH   = 1024,
    parameter int WIDTH   = 32,
    parameter int ENTRIES = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Lookups, one per copy
    input  logic [              1:0]                    i_rd_en,
    input  logic [              1:0][$clog2(DEPTH)-1:0] i_rd_addr,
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
  localparam int ROW_DEPTH = 256;
  localparam int ROWS = DEPTH / ROW_DEPTH;
  localparam int ROW_W = $clog2(ROWS);
  localparam int WORD_W = $clog2(ROW_DEPTH);

  typedef logic [ADDR_W-1:0] addr_t;

  // An entry is valid while a copy still waits for its row
  logic  [ENTRIES-1:0]             valid;
  logic  [ENTRIES-1:0][COPIES-1:0] dirty_r;
  addr_t [ENTRIES-1:0]             addr_r;
  logic  [ENTRIES-1:0][ WIDTH-1:0] data_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) valid[e] = dirty_r[e] != '0;
  end

  // RAM reads per copy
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
  logic  [COPIES-1:0][ENTRIES-1:0] drain_first;
  logic  [COPIES-1:0]              drain;
  addr_t [COPIES-1:0]              drain_addr;
  logic  [COPIES-1:0][  WIDTH-1:0] drain_data;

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

  // Address sources per copy: lookup 0, lookup 1, or a local address (fill, drain or update
  // read) that is zero whenever a lookup is picked. Copy 0 serves lookup 0 unless it fills or
  // drains. Copy 1 takes lookup 0 on a swap, else lookup 1 when nothing local needs it.
  logic  [COPIES-1:0] lookup0_sel;
  logic  [COPIES-1:0] lookup1_sel;
  logic  [COPIES-1:0] lookup0_en;
  logic  [COPIES-1:0] lookup1_en;
  logic  [COPIES-1:0] local_en;
  addr_t [COPIES-1:0] local_addr;
  logic  [COPIES-1:0] we;

  assign lookup0_sel[0] = !i_fill_en && !drain[0];
  assign lookup1_sel[0] = 1'b0;
  assign lookup0_en[0] = !i_fill_en && ram_rd[0];
  assign lookup1_en[0] = 1'b0;
  assign local_en[0] = i_fill_en || drain[0];
  assign local_addr[0] = i_fill_en ? i_fill_addr : (drain[0] ? drain_addr[0] : '0);

  assign lookup0_sel[1] = !i_fill_en && swap;
  assign lookup1_sel[1] = !i_fill_en && !drain[1] && !i_upd_en && !swap;
  assign lookup0_en[1] = lookup0_sel[1];
  assign lookup1_en[1] = !i_fill_en && i_rd_en[1] && !i_upd_en;
  assign local_en[1] = i_fill_en || drain[1] || i_upd_en;
  assign local_addr[1]  = i_fill_en ? i_fill_addr :
                          (drain[1] ? drain_addr[1] : (i_upd_en ? i_upd_addr : '0));

  for (genvar k = 0; k < COPIES; k++) begin : g_we
    assign we[k] = drain[k] || i_fill_en;
  end

  // RAM copies, one macro per row
  logic [COPIES-1:0][WIDTH-1:0] ram_data;
  logic [ ROW_W-1:0]            rd_row     [2];
  logic [COPIES-1:0][ROW_W-1:0] read_row_r;

  assign rd_row[0] = i_rd_addr[0][ADDR_W-1:WORD_W];
  assign rd_row[1] = i_rd_addr[1][ADDR_W-1:WORD_W];

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    addr_t                        addr;
    logic  [ROW_W-1:0]            local_row;
    logic  [ ROWS-1:0]            row_ce;
    logic  [WIDTH-1:0]            wdata;
    logic  [ ROWS-1:0][WIDTH-1:0] row_data;

    assign addr = ({ADDR_W{lookup0_sel[k]}} & i_rd_addr[0]) |
                  ({ADDR_W{lookup1_sel[k]}} & i_rd_addr[1]) | local_addr[k];
    assign local_row = local_addr[k][ADDR_W-1:WORD_W];
    assign wdata = i_fill_en ? i_fill_data : drain_data[k];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_ce[r] = (lookup0_en[k] && (rd_row[0] == ROW_W'(r))) ||
                         (lookup1_en[k] && (rd_row[1] == ROW_W'(r))) ||
                         (local_en[k] && (local_row == ROW_W'(r)));

      lk_ram_1p #(
          .DEPTH(ROW_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (row_ce[r]),
          .i_we   (we[k]),
          .i_addr (addr[WORD_W-1:0]),
          .i_wdata(wdata),
          .o_rdata(row_data[r])
      );
    end

    // The row of the last read picks the output, so writes to other rows leave it alone
    always_ff @(posedge i_clk) begin
      if (ram_rd[k] && !we[k]) read_row_r[k] <= addr[ADDR_W-1:WORD_W];
    end

    assign ram_data[k] = row_data[read_row_r[k]];
  end

  // Read bypass. The compares run on registered addresses beside the RAM access, so only the last
  // select sits after the RAM data.
  localparam int READS = COPIES + 1;

  logic                         swap_r;
  addr_t [READS-1:0]            rd_addr_r;
  logic  [READS-1:0][WIDTH-1:0] rd_ram;
  logic  [READS-1:0][WIDTH-1:0] rd_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_r <= 1'b0;
    end else begin
      swap_r <= swap;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < COPIES; k++) begin
      if (i_rd_en[k]) rd_addr_r[k] <= i_rd_addr[k];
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_wr_en |-> (merge || (valid != '1)))
  else $error("lk_btb_way: write with the buffer full");

  a_rows_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $onehot0(same))
  else $error("lk_btb_way: one row buffered twice");

  a_update_read_copy_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_upd_en |-> !i_rd_en[1])
  else $error("lk_btb_way: update read through copy 1 beside a lookup on it");

  a_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_fill_en |-> (valid == '0) && !i_wr_en && !i_upd_en && (i_rd_en == '0))
  else $error("lk_btb_way: fill beside a read, a write or a buffered row");

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_wr_en |-> !$isunknown(
      i_wr_addr
  ))
  else $error("lk_btb_way: write to an unknown row");

  for (genvar k = 0; k < COPIES; k++) begin : g_copy_check
    a_one_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $onehot0(
        g_copy[k].row_ce
    ))
    else $error("lk_btb_way: copy %0d enables more than one row", k);
  end

  // Every read returns the last row written to its address in or before its cycle. The expected
  // row comes from a table of every write and fill kept beside the buffer, so a write that the
  // buffer loses or a stale bypass shows as a mismatch on the next read of that row.
  logic  [WIDTH-1:0]            written        [DEPTH];
  logic  [DEPTH-1:0]            written_known;
  logic  [READS-1:0]            expect_known_r;
  logic  [READS-1:0][WIDTH-1:0] expect_r;
  logic  [READS-1:0]            read_en;
  addr_t [READS-1:0]            read_addr;

  assign read_en   = {i_upd_en, i_rd_en};
  assign read_addr = {i_upd_addr, i_rd_addr};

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
    else $error("lk_btb_way: read %0d of row %0d returned a stale row", r, rd_addr_r[r]);
  end

  c_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_wr_en && merge);

  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) valid == '1);

  c_split_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) drain[1] && !drain[0]);

  c_swap_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) swap && drain[0]);
`endif

endmodule
