// Miss path of the instruction cache around the fill buffers: the prefetch
// probe queue, the tag bank port shared by fetch, probes and installs, and the
// tag row an install writes. An install reads its tag row one cycle ahead and
// rewrites it whole, with the victim way's tag, tag parity and data parity
// replaced, because a row has no write mask.
module lk_icache_miss
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_flush,
    input  logic                                            i_fence,
    input  probe_t                                          i_probe,
    output logic                                            o_probe_ready,
    output logic                                            o_pf1_valid,
    output line_t                                           o_pf1_line,
    input  logic       [IC_TAG_BANKS-1:0]                   i_queue_tag_en,
    input  logic       [IC_TAG_BANKS-1:0]                   i_fetch_tag_en,
    input  logic       [IC_TAG_BANKS-1:0][    IC_ROW_W-1:0] i_fetch_tag_row,
    output logic       [IC_TAG_BANKS-1:0]                   o_tag_busy,
    output logic       [IC_TAG_BANKS-1:0]                   o_tag_rd_en,
    output logic       [IC_TAG_BANKS-1:0][    IC_ROW_W-1:0] o_tag_rd_row,
    input  logic       [IC_TAG_BANKS-1:0][IC_TAG_RAM_W-1:0] i_ram_tags,
    input  logic                                            i_fill_tag_read,
    input  logic       [    IC_SET_W-1:0]                   i_fill_tag_read_set,
    input  fill_done_t                                      i_fill_done,
    input  logic       [IC_LINE_BITS-1:0]                   i_fill_line,
    input  logic       [    IC_WAY_W-1:0]                   i_victim_way,
    output logic                                            o_install,
    output logic       [IC_TAG_RAM_W-1:0]                   o_install_tag_row
);

  logic        install_busy;
  logic  [1:0] probe_count_r;
  logic        probe_head_r;
  line_t [1:0] probe_line_r;
  line_t       probe_in_line_r;
  logic        probe_in_we_r;
  logic        probe_in_slot_r;
  line_t [1:0] probe_line;
  line_t       probe_head_line;
  logic        probe_full;
  logic        probe_accept;
  logic        probe_go;
  logic  [1:0] probe_bank;
  logic        pf1_valid_r;
  line_t       pf1_line_r;

  // Banks taken by the install: the tag read in the cycle before the write,
  // then the write of the tag row and of the two data banks under it
  assign install_busy = i_fill_done.valid && !i_fill_done.err && !i_fill_done.dropped;
  for (genvar t = 0; t < IC_TAG_BANKS; t++) begin : g_tag_busy
    assign o_tag_busy[t] = (install_busy && (i_fill_done.set[1:0] == 2'(t))) ||
                           (i_fill_tag_read && (i_fill_tag_read_set[1:0] == 2'(t)));
  end

  // Tag bank reads. The install read comes first, then the fetch, and the
  // probe row is the default, so the probe decision never selects a row.
  always_comb begin
    for (int t = 0; t < IC_TAG_BANKS; t++) begin
      o_tag_rd_en[t]  = i_fetch_tag_en[t] || (probe_go && (probe_bank == 2'(t)));
      o_tag_rd_row[t] = i_fetch_tag_en[t] ? i_fetch_tag_row[t] : probe_head_line[IC_SET_W-1:2];
    end
    if (i_fill_tag_read) begin
      o_tag_rd_en[i_fill_tag_read_set[1:0]]  = 1'b1;
      o_tag_rd_row[i_fill_tag_read_set[1:0]] = i_fill_tag_read_set[IC_SET_W-1:2];
    end
  end

  // Probe queue of two lines, the head read in cycles that leave its tag bank
  // free. We test the banks the fetch queue asks for before a redirect or
  // restart is applied, to keep the redirect inputs off this late decision. A
  // redirect drops the probe anyway, and the restart wins the row select above.
  // Only the head pointer moves, and ready only looks at the count.
  assign probe_full = probe_count_r[1];
  assign probe_head_line = probe_line[probe_head_r];
  assign probe_bank = probe_head_line[1:0];
  assign probe_go = (probe_count_r != 2'd0) && !o_tag_busy[probe_bank] &&
      !i_queue_tag_en[probe_bank];
  assign o_probe_ready = !i_flush && !probe_full;
  assign probe_accept = i_probe.valid && o_probe_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      probe_count_r <= '0;
      probe_head_r  <= 1'b0;
      pf1_valid_r   <= 1'b0;
    end else begin
      probe_count_r <= probe_count_r + 2'(probe_accept) - 2'(probe_go);
      if (probe_go) probe_head_r <= !probe_head_r;
      pf1_valid_r <= probe_go;
    end
  end

  // A free slot may take a line that is not accepted, because nothing reads it.
  // The probe valid comes too late to enable the slot registers, so every
  // line is caught in probe_in_line_r and written to its slot a cycle later.
  // Until then the slot is read through the bypass below.
  always_ff @(posedge i_clk) begin
    probe_in_line_r <= i_probe.line;
    probe_in_we_r   <= i_probe.valid && !probe_full;
    probe_in_slot_r <= probe_head_r ^ probe_count_r[0];
    if (probe_in_we_r) probe_line_r[probe_in_slot_r] <= probe_in_line_r;
    pf1_line_r <= probe_head_line;
  end

  for (genvar s = 0; s < 2; s++) begin : g_probe_line
    assign probe_line[s] = (probe_in_we_r && (probe_in_slot_r == 1'(s))) ? probe_in_line_r :
        probe_line_r[s];
  end

  assign o_pf1_valid = pf1_valid_r;
  assign o_pf1_line  = pf1_line_r;

  // Install. The bits between the tag parity and the data parity belong to no
  // way and are written as zero.
  assign o_install   = install_busy && !i_fence;

  always_comb begin
    logic [IC_LINE_WORDS-1:0] data_parity;
    for (int i = 0; i < IC_LINE_WORDS; i++) begin
      data_parity[i] = ^i_fill_line[IC_WORD_BITS*i+:IC_WORD_BITS];
    end
    o_install_tag_row = i_ram_tags[i_fill_done.set[1:0]];
    o_install_tag_row[IC_DATA_PAR_LSB-1:IC_TAG_PAR_LSB+IC_WAYS] = '0;
    o_install_tag_row[i_victim_way*IC_TAG_W+:IC_TAG_W] = i_fill_done.ppn;
    o_install_tag_row[IC_TAG_PAR_LSB+int'(i_victim_way)] = ^i_fill_done.ppn;
    o_install_tag_row[IC_DATA_PAR_LSB+i_victim_way*IC_LINE_WORDS+:IC_LINE_WORDS] = data_parity;
  end

  logic unused_done;
  assign unused_done = ^{i_fill_done.id, i_fill_done.set[IC_SET_W-1:2]};

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_probe_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) probe_count_r <= 2'd2)
  else $error("lk_icache_miss: probe queue holds more than two lines");

  a_probe_row_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      probe_go && !i_flush |-> !i_fetch_tag_en[probe_bank] &&
      (!i_fill_tag_read || (i_fill_tag_read_set[1:0] != probe_bank)))
  else $error("lk_icache_miss: probe lost its tag bank outside a redirect");

  a_install_row_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) install_busy |-> $past(
      i_fill_tag_read
  ) && ($past(
      i_fill_tag_read_set
  ) == i_fill_done.set))
  else $error("lk_icache_miss: install without the read of its tag row");
`endif

endmodule
