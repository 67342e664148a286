// FTQ prefetch: walks the blocks after the entry being fetched and sends each
// of their lines to the cache probe port once, no more than IC_PROBE_AHEAD
// lines beyond the fetch. Nothing is probed in a fetch, redirect or restart cycle.
module lk_ftq_probe
  import lk_pkg::*;
  import lk_ftq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Queue pointers and events
    input logic      i_flush,
    input logic      i_hold,
    input ftq_eptr_t i_flush_entry,
    input ftq_eptr_t i_wr,
    input ftq_eptr_t i_fetch,
    input logic      i_fetch_take,
    input logic      i_enable,

    // The block under the probe pointer
    output ftq_bptr_t       o_blk_idx,
    input  ftq_blk_t        i_blk,
    input  logic      [1:0] i_written,

    output probe_t o_probe,
    input  logic   i_probe_ready
);

  localparam int PROBE_CNT_W = 3;

  logic      [PROBE_CNT_W-1:0] probed_r          [FTQ_ENTRIES];
  ftq_bptr_t                   probe_r;
  logic                        second_r;
  logic      [PROBE_CNT_W-1:0] ahead_r;
  logic                        last_line_valid_r;
  line_t                       last_line_r;

  ftq_eptr_t                   fetch_next;
  logic                        live;
  logic      [            5:0] last_slot;
  line_t                       line;
  logic                        crosses;
  logic                        skip;
  logic                        step;
  logic                        sent;
  ftq_bptr_t                   next;
  logic                        unused_blk;

  assign fetch_next = i_fetch + ftq_eptr_t'(1);
  assign o_blk_idx  = probe_r;

  always_comb begin
    live = entry_before(probe_r.entry, i_wr) && entry_before(i_fetch, probe_r.entry) &&
        i_written[probe_r.pos] && !i_hold && !i_fetch_take && i_enable;
    last_slot = {1'b0, i_blk.start[LINE_OFF_W-1:1]} +
        (i_blk.exit_valid ? 6'(i_blk.exit_slot) : 6'(i_blk.nslots) - 6'd1);
    crosses = last_slot[LINE_OFF_W-1];
    line = i_blk.start[PC_W-1:LINE_OFF_W] + line_t'(second_r);
    skip = last_line_valid_r && (line == last_line_r);
    o_probe.valid = live && !skip && (int'(ahead_r) < IC_PROBE_AHEAD);
    o_probe.line = line;
    sent = o_probe.valid && i_probe_ready;
    step = sent || (live && skip);
    next = next_block(probe_r, i_written[1]);
  end

  assign unused_blk = ^{i_blk.start[0], i_blk.next, i_blk.ras_op, i_blk.types};

  // Lines probed per entry. Counts of squashed entries are cleared with them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) probed_r[e] <= '0;
    end else if (i_flush) begin
      for (int e = 0; e < FTQ_ENTRIES; e++) probed_r[e] <= '0;
    end else begin
      if (i_fetch_take) probed_r[i_fetch[FTQ_ENTRY_W-1:0]] <= '0;
      if (sent) begin
        probed_r[probe_r.entry[FTQ_ENTRY_W-1:0]] <= probed_r[probe_r.entry[FTQ_ENTRY_W-1:0]] +
            PROBE_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r.entry     <= ftq_eptr_t'(1);
      probe_r.pos       <= 1'b0;
      second_r          <= 1'b0;
      ahead_r           <= '0;
      last_line_valid_r <= 1'b0;
      last_line_r       <= '0;
    end else if (i_flush) begin
      probe_r.entry     <= i_flush_entry;
      probe_r.pos       <= 1'b0;
      second_r          <= 1'b0;
      ahead_r           <= '0;
      last_line_valid_r <= 1'b0;
    end else if (i_fetch_take) begin
      ahead_r <= ahead_r - probed_r[fetch_next[FTQ_ENTRY_W-1:0]];
      if (!entry_before(fetch_next, probe_r.entry)) begin
        probe_r.entry <= fetch_next + ftq_eptr_t'(1);
        probe_r.pos   <= 1'b0;
        second_r      <= 1'b0;
      end
    end else begin
      if (sent) begin
        ahead_r           <= ahead_r + PROBE_CNT_W'(1);
        last_line_valid_r <= 1'b1;
        last_line_r       <= line;
      end
      if (step) begin
        if (!second_r && crosses) begin
          second_r <= 1'b1;
        end else begin
          second_r <= 1'b0;
          probe_r  <= next;
        end
      end else if (!live && entry_before(probe_r.entry, i_wr) && !i_written[probe_r.pos]) begin
        probe_r <= next;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_probe_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) int'(ahead_r) <= IC_PROBE_AHEAD)
  else $error("lk_ftq_probe: prefetch ran more than %0d lines ahead", IC_PROBE_AHEAD);

  a_probe_after_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_probe.valid |-> entry_before(
      i_fetch, probe_r.entry
  ) && entry_before(
      probe_r.entry, i_wr
  ))
  else $error("lk_ftq_probe: probe of entry %0d outside the unfetched entries", probe_r.entry);

  a_probe_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_probe.valid |-> i_written[probe_r.pos])
  else
    $error("lk_ftq_probe: probe of block %0d.%0d that P2 never wrote", probe_r.entry, probe_r.pos);
`endif

endmodule
