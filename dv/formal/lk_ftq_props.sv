// Order and ownership properties of the FTQ, checked against our own view of its pairs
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
    input logic     [            1:0] fetch_blk_valid,
    input logic                       fetch_first_pos,
    input logic                       i_fetch_ready,
    input logic                       i_retire_valid,
    input ftq_idx_t                   i_retire_ftq,
    input logic     [  FTQ_ENTRY_W:0] head_r,
    input logic     [  FTQ_ENTRY_W:0] wr_r,
    input logic     [  FTQ_ENTRY_W:0] fetch_r,
    input logic                       fetch_second,
    input logic     [FTQ_ENTRY_W+1:0] ret_r,
    input logic     [FTQ_ENTRY_W+1:0] ret_end_r,
    input logic     [            1:0] written_r      [FTQ_ENTRIES]
);

  localparam int N = FTQ_ENTRIES;
  localparam int W = FTQ_ENTRY_W;
  localparam int STALL_LEVEL = FTQ_ENTRIES - 3;

  // Entry pointers carry a wrap bit. A block pointer is an entry pointer and a position.
  typedef logic [W-1:0] entry_t;
  typedef logic [W:0] eptr_t;
  typedef logic [W+1:0] rank_t;
  typedef struct packed {
    eptr_t ptr;
    logic  pos;
  } bptr_t;

  // Our view of the queue. The entries from the head up to the write pointer are held: the kept
  // youngest retired block, if any, and then the live blocks from the oldest one on. The back end
  // has retired every live block before the retire end, and fetch has taken every entry before
  // the fetch pointer. Fetch takes the restart block from the restart itself, so the restart entry
  // sits at the fetch pointer with its block 0 taken (half_r) until P2 writes it. Fetch then
  // steps over an entry of one block and takes position 1 of a pair alone.
  eptr_t         wptr_r;
  eptr_t         fptr_r;
  bptr_t         optr_r;
  bptr_t         rend_r;
  logic          keep_valid_r;
  bptr_t         keep_r;
  logic  [N-1:0] pair_r;
  logic          pending_r;
  logic          half_r;

  eptr_t         head;
  eptr_t         occ;

  assign head = keep_valid_r ? keep_r.ptr : optr_r.ptr;
  assign occ  = wptr_r - head;

  function automatic bptr_t block_of(ftq_idx_t idx);
    return bptr_t'{ptr: head + eptr_t'(entry_t'(idx.entry - head[W-1:0])), pos: idx.pos};
  endfunction

  function automatic ftq_idx_t idx_of(bptr_t blk);
    return ftq_idx_t'{entry: blk.ptr[W-1:0], pos: blk.pos};
  endfunction

  // Place in line, counted from the head
  function automatic rank_t rank(bptr_t blk);
    return {eptr_t'(blk.ptr - head), blk.pos};
  endfunction

  function automatic logic has_pair(bptr_t blk);
    return pair_r[blk.ptr[W-1:0]];
  endfunction

  // The block after blk, inside its pair when the pair holds two
  function automatic bptr_t after(bptr_t blk, logic two);
    if (!blk.pos && two) return bptr_t'{ptr: blk.ptr, pos: 1'b1};
    return bptr_t'{ptr: blk.ptr + 1'b1, pos: 1'b0};
  endfunction

  function automatic logic alive(bptr_t blk);
    logic in_line;
    in_line = eptr_t'(blk.ptr - optr_r.ptr) < eptr_t'(wptr_r - optr_r.ptr);
    if (blk.pos) return in_line && has_pair(blk);
    return in_line && !((blk.ptr == optr_r.ptr) && optr_r.pos);
  endfunction

  function automatic logic retired(bptr_t blk);
    return alive(blk) && (rank(blk) < rank(rend_r));
  endfunction

  function automatic logic fetched(bptr_t blk);
    if (half_r && (blk.ptr == fptr_r) && !blk.pos) return 1'b1;
    return eptr_t'(blk.ptr - head) < eptr_t'(fptr_r - head);
  endfunction

  // Redirect
  bptr_t named;
  bptr_t named_after;
  logic  named_alive;
  logic  named_fetched;
  logic  named_keep;
  logic  named_empty;
  logic  redirect_live;
  logic  keeps_retired;
  eptr_t wbase;
  eptr_t occ_left;

  assign named = block_of(redirect_ftq);
  assign named_alive = alive(named);
  assign named_fetched = fetched(named);
  assign named_keep = keep_valid_r && (keep_r == named);
  assign named_empty = eptr_t'(named.ptr - head) >= occ;
  assign redirect_live = redirect_valid && (named_alive || named_keep);
  assign wbase = redirect_live ? named.ptr + 1'b1 : wptr_r;
  assign occ_left = redirect_live ? wbase - head : occ;

  // Back-end retire: the named block and every older live one
  bptr_t retire_named;
  bptr_t retire_after;
  logic  retire_live;
  bptr_t rend_mark;

  assign retire_named = block_of(i_retire_ftq);
  assign retire_live  = alive(retire_named) && fetched(retire_named);
  assign retire_after = after(retire_named, has_pair(retire_named));

  always_comb begin
    rend_mark = rend_r;
    if (i_retire_valid && alive(retire_named) && (rank(retire_after) > rank(rend_r))) begin
      rend_mark = retire_after;
    end
  end

  // A redirect leaves every retired block in place
  assign named_after = after(named, has_pair(named));
  always_comb begin
    if (named_keep) keeps_retired = rend_mark == optr_r;
    else keeps_retired = rank(rend_mark) <= rank(named_after);
  end

  // Moves to the update queue and fetch
  bptr_t       next_out;
  logic        first_ready;
  logic        second_ready;
  logic  [1:0] moves;
  logic        p2_write;
  logic        fetch_left;

  assign next_out = after(optr_r, has_pair(optr_r));
  assign first_ready = retired(optr_r);
  assign second_ready = retired(next_out);
  assign moves = {retire_valid[1] && i_retire_ready, retire_valid[0] && i_retire_ready};
  assign p2_write = p2_valid[0];
  assign fetch_left = eptr_t'(fptr_r - head) < occ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r       <= '0;
      fptr_r       <= '0;
      optr_r       <= '0;
      rend_r       <= '0;
      keep_valid_r <= 1'b0;
      keep_r       <= '0;
      pair_r       <= '0;
      pending_r    <= 1'b1;
      half_r       <= 1'b0;
    end else begin
      eptr_t         wptr;
      eptr_t         fptr;
      bptr_t         optr;
      bptr_t         rend;
      logic  [N-1:0] pair;
      logic          half;
      half = half_r;
      wptr = wptr_r;
      fptr = fptr_r;
      optr = optr_r;
      rend = rend_mark;
      pair = pair_r;

      // Moves, oldest first
      for (int k = 0; k < 2; k++) begin
        if (moves[k]) begin
          keep_r       <= optr;
          keep_valid_r <= 1'b1;
          optr = after(optr, pair[optr.ptr[W-1:0]]);
        end
      end

      // A redirect that names position 0 discards position 1 of the same entry too. The oldest
      // block and the retire end then step over that position.
      if (redirect_live) begin
        if (!named.pos) pair[named.ptr[W-1:0]] = 1'b0;
        if (optr.pos && !pair[optr.ptr[W-1:0]]) optr = after(optr, 1'b0);
        if (rend.pos && !pair[rend.ptr[W-1:0]]) rend = after(rend, 1'b0);
        wptr = wbase;
        fptr = wbase;
        half = 1'b0;
      end

      // Restart
      if (restart_valid) begin
        if (restart_bad) begin
          pair[wbase[W-1:0]] = 1'b0;
          wptr               = wbase + 1'b1;
          fptr               = wbase + 1'b1;
          half               = 1'b0;
        end else begin
          wptr = wbase;
          fptr = wbase;
          half = 1'b1;
        end
      end

      // P2 write and fetch. A restart entry of one block is stepped over as it is written.
      if (p2_write) begin
        pair[wptr_r[W-1:0]] = p2_valid[1];
        wptr                = wptr_r + 1'b1;
        if (half_r && (fptr_r == wptr_r) && !p2_valid[1]) begin
          fptr = fptr_r + 1'b1;
          half = 1'b0;
        end
      end
      if (fetch_valid && i_fetch_ready && !redirect_valid && !restart_valid) begin
        fptr = fptr_r + 1'b1;
        half = 1'b0;
      end

      wptr_r    <= wptr;
      fptr_r    <= fptr;
      optr_r    <= optr;
      rend_r    <= rend;
      pair_r    <= pair;
      half_r    <= half;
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
  logic p_view;

  ftq_idx_t wr_expect;
  ftq_idx_t first_expect;
  ftq_idx_t second_expect;

  assign wr_expect = idx_of(bptr_t'{ptr: wptr_r, pos: 1'b0});
  assign first_expect = idx_of(optr_r);
  assign second_expect = idx_of(next_out);

  assign p_write_slot = !p2_write || (o_wr_idx == wr_expect);
  assign p_write_free = !p2_write || (eptr_t'(block_of(o_wr_idx).ptr - head) >= occ);
  assign p_retire0_order = !retire_valid[0] || ((retire_ftq[0] == first_expect) && first_ready);
  assign p_retire1_order = !retire_valid[1] ||
      (retire_valid[0] && (retire_ftq[1] == second_expect) && second_ready);
  assign p_retire_goes = !first_ready || (retire_valid[0] && (retire_valid[1] == second_ready));
  assign p_fetch_order = !fetch_valid ||
      ((fetch_entry == fptr_r[W-1:0]) && fetch_left && (fetch_first_pos == half_r) &&
       (fetch_blk_valid == (half_r ? 2'b01 : {pair_r[fptr_r[W-1:0]], 1'b1})));
  assign p_fetch_goes = !fetch_left || redirect_valid || restart_valid || fetch_valid;
  assign p_restart_ok = o_restart_ok == (int'(occ_left) < N);
  assign p_stall = o_stall == (int'(occ) >= STALL_LEVEL);

  // Our own view stays a queue: the head, the oldest block, the retire end and the write pointer
  // come in that order, fetch lies between the oldest entry and one past the write pointer, a
  // pointer to position 1 names a pair, the kept block comes just before the oldest one, a
  // waiting restart has no fetch pending, and every retired block went to fetch. Until the first
  // block leaves, nothing is kept and the oldest block is the first one. A restart entry whose
  // block 0 went to fetch is not yet written, or holds a pair.
  logic [11:0] view;

  always_comb begin
    view[0] = int'(occ) <= N;
    view[1] = rank(optr_r) <= rank(rend_r);
    view[2] = rank(rend_r) <= rank(bptr_t'{ptr: wptr_r, pos: 1'b0});
    view[3] = (eptr_t'(optr_r.ptr - head) <= eptr_t'(fptr_r - head)) &&
        (eptr_t'(fptr_r - head) <= occ + 1'b1);
    view[4] = !optr_r.pos || has_pair(optr_r);
    view[5] = !rend_r.pos || has_pair(rend_r);
    view[6] = !keep_valid_r || (after(keep_r, has_pair(keep_r)) == optr_r) ||
        (after(keep_r, 1'b0) == optr_r);
    view[7] = !pending_r || (fptr_r == wptr_r);
    view[8] = rank(rend_r) <= rank(bptr_t'{ptr: fptr_r, pos: half_r});
    view[9] = !keep_valid_r || !keep_r.pos || has_pair(keep_r);
    view[10] = keep_valid_r || (optr_r == '0);
    view[11] = !half_r || (!pending_r && ((fptr_r == wptr_r) || pair_r[fptr_r[W-1:0]]));
  end

  assign p_view = &view;

  // The unit's own pointers and written bits against our view. Its retire pointer may still name
  // position 1 of an entry that a redirect cut back to one block, which our oldest block has
  // already stepped over.
  bptr_t         ret_block;
  bptr_t         ret_end_block;
  bptr_t         ret_seen;
  logic          p_link_ptr;
  logic  [N-1:0] p_link_entry;

  assign ret_block = ret_r;
  assign ret_end_block = ret_end_r;
  always_comb begin
    ret_seen = ret_block;
    if (ret_block.pos && !written_r[ret_block.ptr[W-1:0]][1]) ret_seen = after(ret_block, 1'b0);
  end

  assign p_link_ptr = (wr_r == wptr_r) && (fetch_r == fptr_r) && (fetch_second == half_r) &&
      (head_r == head) &&
      (ret_seen == optr_r) && (eptr_t'(ret_block.ptr - head) <= 1) && (ret_end_block == rend_r);

  for (genvar e = 0; e < N; e++) begin : g_link
    assign p_link_entry[e] = (written_r[e][1] == pair_r[e]) &&
        ((eptr_t'(entry_t'(entry_t'(e) - head[W-1:0])) >= occ) || written_r[e][0]);
  end

  // Predictor and back-end rules. P2 writes a pair with its block 0.
  logic e_pair;
  logic e_p2_write;
  logic e_restart;
  logic e_redirect;
  logic e_retire;

  assign e_pair = !p2_valid[1] || p2_valid[0];
  assign e_p2_write = !p2_write ||
      (!redirect_valid && !restart_valid && !pending_r && (int'(occ) < N));
  assign e_restart = !restart_valid ||
      (o_restart_ok && (redirect_live || (pending_r && !redirect_valid)) &&
       (restart_ftq.entry == wbase[W-1:0]) && !restart_ftq.pos);

  // A redirect names a fetched live block or the kept one and discards no retired block. One
  // that names an entry holding nothing (in the reset walk) must leave the queue alone.
  assign e_redirect = !redirect_valid ||
      ((((named_alive && named_fetched) || named_keep) && keeps_retired) || named_empty);

  assign e_retire = !i_retire_valid || retire_live || (keep_valid_r && (keep_r == retire_named));

  // Cases: both blocks of a pair leave in one cycle, a redirect names position 1, position 0 of a
  // pair or the kept block, and a bad restart
  logic c_pair_leaves_now;
  logic c_redirect_pos1_now;
  logic c_redirect_pos0_now;
  logic c_redirect_keep_now;
  logic c_bad_restart_now;

  assign c_pair_leaves_now   = (&moves) && retire_ftq[1].pos;
  assign c_redirect_pos1_now = redirect_live && named_alive && named.pos;
  assign c_redirect_pos0_now = redirect_live && named_alive && !named.pos && has_pair(named);
  assign c_redirect_keep_now = redirect_live && named_keep && (occ > 1);
  assign c_bad_restart_now   = restart_valid && restart_bad;

  // Full queue and pointer wraps. A pointer wraps when it moves forward past entry N-1, which
  // flips its wrap bit. The oldest block is where blocks leave for the update queue.
  eptr_t wptr_last_r;
  eptr_t fptr_last_r;
  eptr_t optr_last_r;
  eptr_t rend_last_r;
  eptr_t head_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_last_r <= '0;
      fptr_last_r <= '0;
      optr_last_r <= '0;
      rend_last_r <= '0;
      head_last_r <= '0;
    end else begin
      wptr_last_r <= wptr_r;
      fptr_last_r <= fptr_r;
      optr_last_r <= optr_r.ptr;
      rend_last_r <= rend_r.ptr;
      head_last_r <= head;
    end
  end

  function automatic logic wrapped(eptr_t last, eptr_t now);
    return (now[W] != last[W]) && (int'(eptr_t'(now - last)) <= N);
  endfunction

  logic c_full_now;
  logic c_full_across_now;
  logic c_write_wrap_now;
  logic c_fetch_wrap_now;
  logic c_oldest_wrap_now;
  logic c_retire_wrap_now;
  logic c_head_wrap_now;

  assign c_full_now        = int'(occ) == N;
  assign c_full_across_now = c_full_now && (head[W-1:0] != '0);
  assign c_write_wrap_now  = wrapped(wptr_last_r, wptr_r);
  assign c_fetch_wrap_now  = wrapped(fptr_last_r, fptr_r);
  assign c_oldest_wrap_now = wrapped(optr_last_r, optr_r.ptr);
  assign c_retire_wrap_now = wrapped(rend_last_r, rend_r.ptr);
  assign c_head_wrap_now   = wrapped(head_last_r, head);

`ifdef FORMAL
  // Proof: the neighbour rules are assumptions, and the first cycle is in reset
  logic init_r = 1'b1;
  always @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (e_pair);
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
      a_view : assert (p_view);
      a_link_ptr : assert (p_link_ptr);
      a_link_entry : assert (&p_link_entry);
    end
  end

`ifdef FTQ_STEER
  // The full queue and the wraps lie more than 30 cycles after reset, too deep for a free search.
  // We steer the neighbours onto the fastest path there: one restart after reset, then a single
  // block written in every cycle the queue allows and taken at once by fetch and the update
  // queue. To fill the queue the back end retires the youngest fetched block or nothing, as the
  // solver chooses, and to wrap the pointers it retires each block as soon as it went to fetch.
  // These assumptions only remove behaviour, so every cover they reach is reachable.
  bptr_t youngest_fetched;
  assign youngest_fetched = bptr_t'{ptr: fptr_r - 1'b1, pos: 1'b0};

  always_comb begin
    if (i_rst_n) begin
      assume (!redirect_valid);
      assume (!restart_valid || !restart_bad);
      assume (!p2_valid[1]);
      assume (p2_write == (!pending_r && !restart_valid && (int'(occ) < N)));
      assume (i_fetch_ready);
      assume (i_retire_ready);
`ifdef FTQ_STEER_FULL
      assume (!i_retire_valid || ((i_retire_ftq == idx_of(youngest_fetched)) &&
                                  alive(youngest_fetched) && !retired(youngest_fetched)));
`else
      assume (i_retire_valid == (alive(youngest_fetched) && !retired(youngest_fetched)));
      assume (!i_retire_valid || (i_retire_ftq == idx_of(youngest_fetched)));
`endif
    end
  end
`endif

  // The deep covers ask whether the case was seen by a step, because the solver checks only the
  // last step, where every case is reachable at once
  logic [6:0] deep_now;
  logic [6:0] deep_seen_r;

  assign deep_now = {c_full_across_now, c_head_wrap_now, c_retire_wrap_now, c_oldest_wrap_now,
                     c_fetch_wrap_now, c_write_wrap_now, c_full_now};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) deep_seen_r <= '0;
    else deep_seen_r <= deep_seen_r | deep_now;
  end

  // Cases the bounded proof must reach
  always_comb begin
    if (!init_r && i_rst_n) begin
      c_pair_leaves : cover (c_pair_leaves_now);
      c_redirect_pos1 : cover (c_redirect_pos1_now);
      c_redirect_pos0 : cover (c_redirect_pos0_now);
      c_redirect_keep : cover (c_redirect_keep_now);
      c_bad_restart : cover (c_bad_restart_now);
      c_full : cover (deep_seen_r[0] || deep_now[0]);
      c_write_wrap : cover (deep_seen_r[1] || deep_now[1]);
      c_fetch_wrap : cover (deep_seen_r[2] || deep_now[2]);
      c_oldest_wrap : cover (deep_seen_r[3] || deep_now[3]);
      c_retire_wrap : cover (deep_seen_r[4] || deep_now[4]);
      c_head_wrap : cover (deep_seen_r[5] || deep_now[5]);
      c_full_across : cover (deep_seen_r[6] || deep_now[6]);
    end
  end
`else
  // Simulation: every rule and property is a concurrent assertion. Messages print sampled values.
  // The reset input is a register that changes at the clock edge, so the checks stay off for a
  // cycle in which it was sampled low as well as while it is low
  logic rst_n_seen_r;
  logic checks_off;

  always @(posedge i_clk) rst_n_seen_r <= i_rst_n;

`ifdef FORMAL
  assign checks_off = !i_rst_n || !rst_n_seen_r;
`else
  // In simulation the checks also wait for the first reset, because the unit's reset register
  // powers up unknown and a coverage simulator judges disable iff before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  assign checks_off = !i_rst_n || !rst_n_seen_r || !checks_armed;
`endif

  a_pair_rule :
  assert property (@(posedge i_clk) disable iff (checks_off) e_pair)
  else $error("ftq props: P2 wrote block 1 without block 0 at %p", $sampled(wr_expect));

  a_p2_write :
  assert property (@(posedge i_clk) disable iff (checks_off) e_p2_write)
  else $error("ftq props: P2 wrote with a restart pending or the queue full");

  a_restart_rule :
  assert property (@(posedge i_clk) disable iff (checks_off) e_restart)
  else
    $error("ftq props: restart %p not allowed or not after the named block", $sampled(restart_ftq));

  a_redirect_rule :
  assert property (@(posedge i_clk) disable iff (checks_off) e_redirect)
  else
    $error(
        "ftq props: redirect to %p not fetched or after a retired block", $sampled(redirect_ftq)
    );

  a_retire_rule :
  assert property (@(posedge i_clk) disable iff (checks_off) e_retire)
  else $error("ftq props: retire names %p, which was not fetched", $sampled(i_retire_ftq));

  a_write_slot :
  assert property (@(posedge i_clk) disable iff (checks_off) p_write_slot)
  else
    $error("ftq props: pair written to %p, expected %p", $sampled(o_wr_idx), $sampled(wr_expect));

  a_write_free :
  assert property (@(posedge i_clk) disable iff (checks_off) p_write_free)
  else $error("ftq props: pair written over held entry %p", $sampled(o_wr_idx));

  a_retire0_order :
  assert property (@(posedge i_clk) disable iff (checks_off) p_retire0_order)
  else $error("ftq props: %p left, expected %p", $sampled(retire_ftq[0]), $sampled(first_expect));

  a_retire1_order :
  assert property (@(posedge i_clk) disable iff (checks_off) p_retire1_order)
  else
    $error(
        "ftq props: %p left second, expected %p", $sampled(retire_ftq[1]), $sampled(second_expect)
    );

  a_retire_goes :
  assert property (@(posedge i_clk) disable iff (checks_off) p_retire_goes)
  else $error("ftq props: retired block %p held back", $sampled(first_expect));

  a_fetch_order :
  assert property (@(posedge i_clk) disable iff (checks_off) p_fetch_order)
  else
    $error(
        "ftq props: fetch of %0d with blocks %b", $sampled(fetch_entry), $sampled(fetch_blk_valid)
    );

  a_fetch_goes :
  assert property (@(posedge i_clk) disable iff (checks_off) p_fetch_goes)
  else $error("ftq props: written pair at entry %0d not offered to fetch", $sampled(fptr_r[W-1:0]));

  a_restart_ok :
  assert property (@(posedge i_clk) disable iff (checks_off) p_restart_ok)
  else $error("ftq props: restart_ok differs from the free entries");

  a_stall :
  assert property (@(posedge i_clk) disable iff (checks_off) p_stall)
  else $error("ftq props: stall differs from the occupancy %0d", $sampled(occ));

  c_pair_leaves :
  cover property (@(posedge i_clk) disable iff (checks_off) c_pair_leaves_now);

  c_redirect_pos1 :
  cover property (@(posedge i_clk) disable iff (checks_off) c_redirect_pos1_now);

  c_redirect_pos0 :
  cover property (@(posedge i_clk) disable iff (checks_off) c_redirect_pos0_now);

  c_redirect_keep :
  cover property (@(posedge i_clk) disable iff (checks_off) c_redirect_keep_now);

  c_bad_restart :
  cover property (@(posedge i_clk) disable iff (checks_off) c_bad_restart_now);

  c_full :
  cover property (@(posedge i_clk) disable iff (checks_off) c_full_now);

  c_write_wrap :
  cover property (@(posedge i_clk) disable iff (checks_off) c_write_wrap_now);

  c_fetch_wrap :
  cover property (@(posedge i_clk) disable iff (checks_off) c_fetch_wrap_now);

  c_oldest_wrap :
  cover property (@(posedge i_clk) disable iff (checks_off) c_oldest_wrap_now);

  c_retire_wrap :
  cover property (@(posedge i_clk) disable iff (checks_off) c_retire_wrap_now);

  c_head_wrap :
  cover property (@(posedge i_clk) disable iff (checks_off) c_head_wrap_now);

  c_full_across :
  cover property (@(posedge i_clk) disable iff (checks_off) c_full_across_now);

  a_view :
  assert property (@(posedge i_clk) disable iff (checks_off) p_view)
  else $error("ftq props: our view of the queue lost its order (%b)", $sampled(view));

  a_link_ptr :
  assert property (@(posedge i_clk) disable iff (checks_off) p_link_ptr)
  else $error("ftq props: the unit's pointers differ from our view");

  a_link_entry :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_link_entry)
  else
    $error("ftq props: the unit's written bits differ from our view (%b)", $sampled(p_link_entry));
`endif

endmodule
