// Order and ownership properties of the FTQ, checked against our own view of its entries
module lk_ftq_props
  import lk_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic     [            1:0] p2_valid,
    input ftq_idx_t                   o_wr_idx,
    input logic                       o_stall,
    input logic                       o_restart_ok,
    input logic     [            1:0] retire_valid,
    input ftq_idx_t [            1:0] retire_ftq,
    input logic                       i_retire_ready,
    input logic                       redirect_valid,
    input ftq_idx_t                   redirect_ftq,
    input logic                       restart_valid,
    input ftq_idx_t                   restart_ftq,
    input logic                       restart_bad,
    input logic                       fetch_valid,
    input logic     [FTQ_ENTRY_W-1:0] fetch_entry,
    input logic                       i_fetch_ready,
    input logic                       i_retire_valid,
    input ftq_idx_t                   i_retire_ftq,
    input logic     [  FTQ_ENTRY_W:0] count,
    input logic     [  FTQ_ENTRY_W:0] wr_r,
    input logic     [  FTQ_ENTRY_W:0] fetch_r,
    input logic     [  FTQ_ENTRY_W:0] head_r,
    input logic     [FTQ_ENTRY_W+1:0] ret_r,
    input logic     [FTQ_ENTRY_W+1:0] ret_end_r,
    input logic     [            1:0] written_r     [FTQ_ENTRIES]
);

  localparam int N = FTQ_ENTRIES;
  localparam int W = FTQ_ENTRY_W;
  localparam int STALL_LEVEL = FTQ_ENTRIES - 3;

  typedef logic [W-1:0] idx_t;

  // Our view of the queue
  logic [N-1:0] alive_r;
  logic [N-1:0] fetched_r;
  logic [N-1:0] retd_r;
  logic         keep_valid_r;
  idx_t         keep_r;
  idx_t         wptr_r;
  idx_t         fptr_r;
  idx_t         optr_r;
  logic         pending_r;

  // Age of an entry: its distance from the oldest entry still in the queue
  function automatic idx_t age(idx_t e, idx_t oldest);
    return e - oldest;
  endfunction

  logic [N-1:0] squash;
  logic [N-1:0] retire_mark;
  logic         named_alive;
  logic         named_keep;
  logic         redirect_live;
  idx_t         named;
  idx_t         wbase;
  logic         p2_write;
  logic         fetch_take;
  logic [  1:0] moves;
  logic [W+1:0] occ;
  logic [W+1:0] occ_left;

  assign named = redirect_ftq.entry;
  assign named_alive = alive_r[named];
  assign named_keep = keep_valid_r && (keep_r == named) && !alive_r[named];
  assign redirect_live = redirect_valid && (named_alive || named_keep);
  assign wbase = redirect_live ? named + 1'b1 : wptr_r;
  assign p2_write = p2_valid[0];
  assign fetch_take = fetch_valid && i_fetch_ready;
  assign moves = {retire_valid[1] && i_retire_ready, retire_valid[0] && i_retire_ready};

  // Entries a redirect discards: every live entry younger than the named one, and a restart
  // block still waiting for its P2 write
  always_comb begin
    for (int e = 0; e < N; e++) begin
      if (!redirect_live) begin
        squash[e] = 1'b0;
      end else if (named_keep) begin
        squash[e] = alive_r[e] || fetched_r[e];
      end else begin
        squash[e] = (alive_r[e] && (age(idx_t'(e), optr_r) > age(named, optr_r))) ||
            (!alive_r[e] && fetched_r[e]);
      end
    end
  end

  // Entries a back-end retire covers: the named one and every older live one
  always_comb begin
    for (int e = 0; e < N; e++) begin
      retire_mark[e] = i_retire_valid && alive_r[i_retire_ftq.entry] && alive_r[e] &&
          (age(idx_t'(e), optr_r) <= age(i_retire_ftq.entry, optr_r));
    end
  end

  always_comb begin
    occ = '0;
    occ_left = '0;
    for (int e = 0; e < N; e++) begin
      occ = occ + (W + 2)'(alive_r[e]);
      occ_left = occ_left + (W + 2)'(alive_r[e] && !squash[e]);
    end
    occ = occ + (W + 2)'(keep_valid_r);
    occ_left = occ_left + (W + 2)'(keep_valid_r);
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r      <= '0;
      fetched_r    <= '0;
      retd_r       <= '0;
      keep_valid_r <= 1'b0;
      keep_r       <= '0;
      wptr_r       <= '0;
      fptr_r       <= '0;
      optr_r       <= '0;
      pending_r    <= 1'b1;
    end else begin
      logic [N-1:0] alive;
      logic [N-1:0] fetched;
      logic [N-1:0] retd;
      idx_t         wptr;
      idx_t         fptr;
      idx_t         optr;
      alive   = alive_r;
      fetched = fetched_r;
      retd    = retd_r | retire_mark;
      wptr    = wptr_r;
      fptr    = fptr_r;
      optr    = optr_r;

      // Moves to the update queue, oldest first
      for (int k = 0; k < 2; k++) begin
        if (moves[k]) begin
          alive[optr]   = 1'b0;
          fetched[optr] = 1'b0;
          retd[optr]    = 1'b0;
          keep_r       <= optr;
          keep_valid_r <= 1'b1;
          optr = optr + 1'b1;
        end
      end

      // Redirect and restart
      alive   = alive & ~squash;
      fetched = fetched & ~squash;
      retd    = retd & ~squash;
      if (redirect_live) begin
        wptr = wbase;
        fptr = wbase;
      end
      if (restart_valid) begin
        fetched[wbase] = 1'b1;
        fptr           = wbase + 1'b1;
        if (restart_bad) begin
          alive[wbase] = 1'b1;
          wptr         = wbase + 1'b1;
        end else begin
          wptr = wbase;
        end
      end

      // P2 write and fetch
      if (p2_write) begin
        alive[wptr_r] = 1'b1;
        wptr          = wptr_r + 1'b1;
      end
      if (fetch_take && !redirect_valid && !restart_valid) begin
        fetched[fptr_r] = 1'b1;
        fptr            = fptr_r + 1'b1;
      end

      alive_r   <= alive;
      fetched_r <= fetched;
      retd_r    <= retd;
      wptr_r    <= wptr;
      fptr_r    <= fptr;
      optr_r    <= optr;
      pending_r <= (pending_r || (redirect_live && !restart_valid)) && !restart_valid;
    end
  end

  // Properties
  logic p_write_slot;
  logic p_write_free;
  logic p_retire0_order;
  logic p_retire1_order;
  logic p_retire_goes;
  logic p_fetch_order;
  logic p_fetch_goes;
  logic p_restart_ok;
  logic p_stall;
  logic p_count;
  logic p_link_ptr;
  logic [N-1:0] p_link_entry;

  assign p_write_slot = !p2_write || (o_wr_idx == ftq_idx_t'{entry: wptr_r, pos: 1'b0});
  assign p_write_free = !p2_write || (!alive_r[wptr_r] && !(keep_valid_r && (keep_r == wptr_r)));
  assign p_retire0_order = !retire_valid[0] || ((retire_ftq[0] == ftq_idx_t
'{entry: optr_r, pos: 1'b0}
      ) && alive_r[optr_r] && retd_r[optr_r]);
  assign p_retire1_order = !retire_valid[1] || (retire_valid[0] && (retire_ftq[1] == ftq_idx_t
'{entry: optr_r + 1'b1, pos: 1'b0}
      ) && alive_r[optr_r+1'b1] && retd_r[optr_r+1'b1]);
  assign p_retire_goes = !(alive_r[optr_r] && retd_r[optr_r]) ||
      (retire_valid[0] &&
       (retire_valid[1] == (alive_r[optr_r+1'b1] && retd_r[optr_r+1'b1])));
  assign p_fetch_order = !fetch_valid ||
      ((fetch_entry == fptr_r) && alive_r[fptr_r] && !fetched_r[fptr_r]);
  assign p_fetch_goes = !(alive_r[fptr_r] && !fetched_r[fptr_r]) || redirect_valid ||
      restart_valid || fetch_valid;
  assign p_restart_ok = o_restart_ok == (int'(occ_left) < N);
  assign p_stall = o_stall == (int'(occ) >= STALL_LEVEL);
  assign p_count = int'(count) == int'(occ);

  // The unit's pointers against our view, so that the proof can start from any matching state.
  // Pointers carry a wrap bit, and an entry's place in line is its distance from ret_r.
  typedef logic [W:0] ptr_t;
  ptr_t ret_ptr;
  ptr_t end_ptr;
  ptr_t n_alive;
  assign ret_ptr = ret_r[W+1:1];
  assign end_ptr = ret_end_r[W+1:1];
  assign n_alive = ptr_t'(occ) - ptr_t'(keep_valid_r);

  function automatic logic in_window(ptr_t from, ptr_t to);
    ptr_t diff;
    diff = to - from;
    return (diff != '0) && (int'(diff) <= N);
  endfunction

  assign p_link_ptr = (int'(occ) <= N) && (wr_r[W-1:0] == wptr_r) && (fetch_r[W-1:0] == fptr_r) &&
      (ret_ptr[W-1:0] == optr_r) && !ret_r[0] && !ret_end_r[0] &&
      (head_r[W-1:0] == (keep_valid_r ? keep_r : optr_r)) &&
      (keep_valid_r == (head_r != ret_ptr)) && (wr_r - ret_ptr == n_alive) &&
      (int'(ptr_t'(fetch_r - ret_ptr)) <= int'(n_alive) + 1) &&
      (int'(ptr_t'(end_ptr - ret_ptr)) <= int'(n_alive)) &&
      (!pending_r || (fetch_r == wr_r)) && ((fetch_r != wr_r + 1'b1) || (int'(occ) < N)) &&
      (!keep_valid_r || written_r[keep_r][0]);

  for (genvar e = 0; e < N; e++) begin : g_link
    ptr_t place;
    assign place = ret_ptr + ptr_t'(age(idx_t'(e), optr_r));
    assign p_link_entry[e] = (alive_r[e] == (int'(age(
        idx_t'(e), optr_r
    )) < int'(n_alive))) && (!alive_r[e] || ((written_r[e] == 2'b01) && (fetched_r[e] == in_window(
        place, fetch_r
    )) && (retd_r[e] == in_window(
        place, end_ptr
    )))) && (alive_r[e] || (fetched_r[e] == ((idx_t'(e) == wptr_r) && (fetch_r == wr_r + 1'b1)))) &&
        (alive_r[e] || !retd_r[e]) && (!retd_r[e] || fetched_r[e]);
  end

  // Predictor and back-end rules
  logic e_one_block;
  logic e_p2_write;
  logic e_restart;
  logic e_redirect;
  logic e_retire;

  assign e_one_block = !p2_valid[1];
  assign e_p2_write = !p2_write ||
      (!redirect_valid && !restart_valid && !pending_r && (int'(occ) < N));
  assign e_restart = !restart_valid ||
      (o_restart_ok && (redirect_live || (pending_r && !redirect_valid)) &&
       (restart_ftq == ftq_idx_t
'{entry: wbase, pos: 1'b0}
      ));

  // A redirect names a block that went to fetch or the kept one, and no retired block is younger
  // than it. A redirect that names neither (one in the reset walk) must leave the queue alone.
  always_comb begin
    e_redirect = !redirect_valid || (!redirect_ftq.pos && (!named_alive || fetched_r[named]));
    for (int e = 0; e < N; e++) begin
      if (redirect_valid && squash[e] && (retd_r[e] || retire_mark[e])) e_redirect = 1'b0;
    end
  end

  assign e_retire = !i_retire_valid ||
      (!i_retire_ftq.pos &&
       ((alive_r[i_retire_ftq.entry] && fetched_r[i_retire_ftq.entry]) ||
        (keep_valid_r && (keep_r == i_retire_ftq.entry))));

`ifdef FORMAL
  // Proof: the neighbour rules are assumptions, and the first cycle is in reset
  logic init_r = 1'b1;
  always @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (e_one_block);
      assume (e_p2_write);
      assume (e_restart);
      assume (e_redirect);
      assume (e_retire);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_write_slot : assert (p_write_slot);
      a_write_free : assert (p_write_free);
      a_retire0_order : assert (p_retire0_order);
      a_retire1_order : assert (p_retire1_order);
      a_retire_goes : assert (p_retire_goes);
      a_fetch_order : assert (p_fetch_order);
      a_fetch_goes : assert (p_fetch_goes);
      a_restart_ok : assert (p_restart_ok);
      a_stall : assert (p_stall);
      a_count : assert (p_count);
      a_link_ptr : assert (p_link_ptr);
      a_link_entry : assert (&p_link_entry);
    end
  end
`else
  // Simulation: every rule and property is a concurrent assertion
  a_one_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_one_block)
  else $error("ftq props: P2 wrote a second block");

  a_p2_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_p2_write)
  else $error("ftq props: P2 wrote with a restart pending or the queue full");

  a_restart_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_restart)
  else $error("ftq props: restart without a redirect or a free entry");

  a_redirect_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_redirect)
  else
    $error("ftq props: redirect to block %0d not yet fetched or discarding a retired one", named);

  a_retire_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_retire)
  else $error("ftq props: retire names block %0d that was not fetched", i_retire_ftq.entry);

  a_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_write_slot)
  else $error("ftq props: P2 block written to entry %0d, expected %0d", o_wr_idx.entry, wptr_r);

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_write_free)
  else $error("ftq props: P2 block written over live entry %0d", wptr_r);

  a_retire0_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_retire0_order)
  else $error("ftq props: block %0d left out of order or before it retired", retire_ftq[0].entry);

  a_retire1_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_retire1_order)
  else $error("ftq props: second block %0d left out of order", retire_ftq[1].entry);

  a_retire_goes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_retire_goes)
  else $error("ftq props: retired block %0d held back", optr_r);

  a_fetch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_fetch_order)
  else $error("ftq props: fetch of entry %0d, expected %0d", fetch_entry, fptr_r);

  a_fetch_goes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_fetch_goes)
  else $error("ftq props: written block %0d not offered to fetch", fptr_r);

  a_restart_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_restart_ok)
  else $error("ftq props: restart_ok differs from the free entries");

  a_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_stall)
  else $error("ftq props: stall differs from the occupancy %0d", occ);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_count)
  else $error("ftq props: count %0d differs from the occupancy %0d", count, occ);

  a_link_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_link_ptr)
  else $error("ftq props: queue pointers differ from the blocks seen");

  a_link_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &p_link_entry)
  else $error("ftq props: entry state differs from the blocks seen");
`endif

endmodule
