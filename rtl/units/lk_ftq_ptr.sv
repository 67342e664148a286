// FTQ write and fetch pointers. Occupancy is counted from the head that retire
// keeps, and P2 is stalled three entries short of full. A redirect keeps the
// named block and moves both pointers just past it. Fetch takes the restart
// block from the restart itself, so the fetch pointer then waits on the restart
// entry for its second block only, and moves on at once when P2 writes that
// entry with one block.
module lk_ftq_ptr
  import lk_pkg::*;
  import lk_ftq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // P2 write, redirect and restart
    input logic                   i_p2_valid,
    input logic                   i_redirect_valid,
    input logic [FTQ_ENTRY_W-1:0] i_named_entry,
    input logic                   i_named_written,
    input logic                   i_restart_valid,
    input logic                   i_restart_bad,
    input logic                   i_p2_second,

    // Head kept by retire, and fetch progress
    input ftq_eptr_t i_head,
    input logic      i_fetch_take,

    output ftq_eptr_t                 o_wr,
    output ftq_eptr_t                 o_fetch,
    output logic                      o_fetch_second,
    output logic                      o_fetch_skip,
    output logic      [FTQ_ENTRY_W:0] o_count,
    output logic                      o_redirect_live,
    output ftq_eptr_t                 o_wr_base,
    output logic                      o_p2_write,
    output logic                      o_bad_write,
    output ftq_idx_t                  o_wr_idx,
    output logic                      o_stall,
    output logic                      o_restart_ok
);

  localparam int STALL_LEVEL = FTQ_ENTRIES - 3;

  typedef logic [FTQ_ENTRY_W-1:0] entry_t;

  ftq_eptr_t                 wr_r;
  ftq_eptr_t                 fetch_r;
  logic                      fetch_second_r;

  logic      [FTQ_ENTRY_W:0] count;
  entry_t                    named_offset;
  logic                      named_live;
  ftq_eptr_t                 named_ptr;
  ftq_eptr_t                 wr_base;
  ftq_eptr_t                 restart_count;
  logic                      redirect_live;
  logic                      p2_write;
  logic                      bad_write;
  logic                      fetch_skip;
  ftq_eptr_t                 fetch_next;

  assign count = wr_r - i_head;
  assign o_wr_idx.entry = wr_r[FTQ_ENTRY_W-1:0];
  assign o_wr_idx.pos = 1'b0;
  assign o_stall = int'(count) >= STALL_LEVEL;

  // Redirect: the named block stays, every younger block goes
  assign named_offset = i_named_entry - i_head[FTQ_ENTRY_W-1:0];
  assign named_live = ({1'b0, named_offset} < count) && i_named_written;
  assign named_ptr = i_head + ftq_eptr_t'(named_offset);
  assign redirect_live = i_redirect_valid && named_live;
  assign wr_base = redirect_live ? named_ptr + ftq_eptr_t'(1) : wr_r;
  assign restart_count = wr_base - i_head;
  assign o_restart_ok = int'(restart_count) < FTQ_ENTRIES;

  assign p2_write = i_p2_valid && !i_redirect_valid && !i_restart_valid;
  assign bad_write = i_restart_valid && i_restart_bad;

  // A restart entry written with one block has nothing left to fetch
  assign fetch_next = fetch_r + ftq_eptr_t'(1);
  assign fetch_skip = p2_write && fetch_second_r && (fetch_r == wr_r) && !i_p2_second;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r           <= '0;
      fetch_r        <= '0;
      fetch_second_r <= 1'b0;
    end else begin
      if (i_restart_valid) begin
        wr_r           <= bad_write ? wr_base + ftq_eptr_t'(1) : wr_base;
        fetch_r        <= bad_write ? wr_base + ftq_eptr_t'(1) : wr_base;
        fetch_second_r <= !bad_write;
      end else if (redirect_live) begin
        wr_r           <= wr_base;
        fetch_r        <= wr_base;
        fetch_second_r <= 1'b0;
      end else begin
        if (p2_write) wr_r <= wr_r + ftq_eptr_t'(1);
        if (i_fetch_take || fetch_skip) begin
          fetch_r        <= fetch_next;
          fetch_second_r <= 1'b0;
        end
      end
    end
  end

  assign o_wr = wr_r;
  assign o_fetch = fetch_r;
  assign o_fetch_second = fetch_second_r;
  assign o_fetch_skip = fetch_skip;
  assign o_count = count;
  assign o_redirect_live = redirect_live;
  assign o_wr_base = wr_base;
  assign o_p2_write = p2_write;
  assign o_bad_write = bad_write;

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) int'(count) <= FTQ_ENTRIES)
  else $error("lk_ftq_ptr: more than %0d entries in use", FTQ_ENTRIES);

  a_write_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) p2_write |-> (int'(count) < FTQ_ENTRIES))
  else $error("lk_ftq_ptr: P2 write to an occupied entry");

  a_restart_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_restart_valid |-> o_restart_ok)
  else $error("lk_ftq_ptr: restart issued with no free entry");

  a_skip_without_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) fetch_skip |-> !i_fetch_take)
  else $error("lk_ftq_ptr: restart entry skipped in a fetch cycle");

  a_fetch_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      (fetch_r == wr_r) || (fetch_r == wr_r + ftq_eptr_t'(1)) || entry_before(
      fetch_r, wr_r
  ))
  else $error("lk_ftq_ptr: fetch pointer beyond the write pointer");

  a_head_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) (i_head == wr_r) || entry_before(
      i_head, wr_r
  ))
  else $error("lk_ftq_ptr: head pointer passed the write pointer");
`endif

endmodule
