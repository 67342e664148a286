// Instruction cache state held in flops: valid bits and tree pseudo-LRU per
// set. Valid bits clear in one cycle, and the clear wins over an install in
// the same cycle. A read that finds bad parity or a multiple hit clears the
// valid bits of those ways. The victim of a fill is the lowest invalid way,
// else the way the tree points at.
module lk_icache_meta
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_clear,
    input  logic       [  IC_FILL_REQS-1:0][IC_SET_W-1:0] i_rd_set,
    output logic       [  IC_FILL_REQS-1:0][ IC_WAYS-1:0] o_rd_valid,
    input  way_inval_t [  IC_FILL_REQS-1:0]               i_inval,
    input  way_touch_t [IC_PAIR_HALVES-1:0]               i_touch,
    input  logic       [      IC_SET_W-1:0]               i_victim_set,
    output logic       [      IC_WAY_W-1:0]               o_victim_way,
    input  logic                                          i_install,
    input  logic       [      IC_SET_W-1:0]               i_install_set,
    input  logic       [      IC_WAY_W-1:0]               i_install_way
);

  logic [IC_SETS-1:0][  IC_WAYS-1:0] valid_r;
  logic [IC_SETS-1:0][  IC_WAYS-1:0] valid_nxt;
  logic [IC_SETS-1:0][IC_PLRU_W-1:0] plru_r;
  logic [IC_SETS-1:0][IC_PLRU_W-1:0] plru_nxt;

  // Tree bit 0 picks the half, bits 1 and 2 the way within it
  function automatic logic [IC_PLRU_W-1:0] plru_touch(logic [IC_PLRU_W-1:0] tree,
                                                      logic [IC_WAY_W-1:0] way);
    logic [IC_PLRU_W-1:0] next;
    next    = tree;
    next[0] = !way[1];
    if (way[1]) next[2] = !way[0];
    else next[1] = !way[0];
    return next;
  endfunction

  // Reads
  for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_read
    assign o_rd_valid[r] = valid_r[i_rd_set[r]];
  end

  // Victim choice
  always_comb begin
    logic [  IC_WAYS-1:0] victim_valid;
    logic [IC_PLRU_W-1:0] tree;
    victim_valid    = valid_r[i_victim_set];
    tree            = plru_r[i_victim_set];
    o_victim_way[1] = tree[0];
    o_victim_way[0] = tree[0] ? tree[2] : tree[1];
    for (int w = IC_WAYS - 1; w >= 0; w--) begin
      if (!victim_valid[w]) o_victim_way = IC_WAY_W'(w);
    end
  end

  // Hits update the replacement state one cycle late. The hit way is known only at the end
  // of F1's tag compare, and the tree update behind it did not fit in the same cycle.
  way_touch_t [IC_PAIR_HALVES-1:0] touch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_r <= '0;
    end else begin
      touch_r <= i_touch;
    end
  end

  // Replacement update, hits in pair order then the install
  always_comb begin
    plru_nxt = plru_r;
    for (int t = 0; t < IC_PAIR_HALVES; t++) begin
      if (touch_r[t].valid) begin
        plru_nxt[touch_r[t].set] = plru_touch(plru_nxt[touch_r[t].set], touch_r[t].way);
      end
    end
    if (i_install) begin
      plru_nxt[i_install_set] = plru_touch(plru_nxt[i_install_set], i_install_way);
    end
  end

  // Valid bits. An install never meets an invalidation of its own set, because
  // the install's tag read keeps every other read off that tag bank.
  always_comb begin
    for (int s = 0; s < IC_SETS; s++) begin
      logic [IC_WAYS-1:0] clear;
      clear = '0;
      for (int r = 0; r < IC_FILL_REQS; r++) begin
        if (i_inval[r].set == IC_SET_W'(s)) clear = clear | i_inval[r].ways;
      end
      valid_nxt[s] = valid_r[s] & ~clear;
    end
    if (i_install) begin
      valid_nxt[i_install_set][i_install_way] = 1'b1;
    end
    if (i_clear) begin
      valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      plru_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      plru_r  <= plru_nxt;
    end
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_install_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) !$isunknown(i_install))
  else $error("lk_icache_meta: install enable unknown");

  way_inval_t [IC_FILL_REQS-1:0] inval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inval_r <= '0;
    else inval_r <= i_inval;
  end

  for (genvar r = 0; r < IC_FILL_REQS; r++) begin : g_inval_check
    a_inval_not_install :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
        i_install && |i_inval[r].ways |-> i_inval[r].set != i_install_set)
    else $error("lk_icache_meta: install and invalidation of one set in one cycle");

    a_inval_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
        (valid_r[inval_r[r].set] & inval_r[r].ways) == '0)
    else $error("lk_icache_meta: invalidated way still valid");
  end

  a_victim_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_install |-> !$isunknown(
      o_victim_way
  ))
  else $error("lk_icache_meta: victim way unknown at install");
`endif

endmodule
