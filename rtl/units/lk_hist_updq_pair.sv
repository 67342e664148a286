// Updates that a retired block B makes for the block A that retired just before it: A's
// second-block target and A's select entry. Port 0's A is the last block of an earlier
// retirement, kept here across cycles, and port 1's A is port 0's block. A block that
// delivered nothing was never executed, so it is passed over and A stays as it was.
module lk_hist_updq_pair
  import lk_pkg::*;
  import lk_hist_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  retire_block_t [1:0] i_retire,
    input  logic                i_accept,
    input  slot_type_e    [1:0] i_exit_type,
    input  hist_upd_t     [1:0] i_exit_upd,
    output btb_update_t   [1:0] o_second,
    output sel_write_t    [1:0] o_sel
);

  typedef struct packed {
    logic                 valid;
    pc_t                  start;
    hist_upd_t            upd;
    logic                 btb_hit;
    logic [BTB_WAY_W-1:0] btb_way;
    pc_t                  second_target;
    sel_key_t             sel_key;
  } earlier_t;

  earlier_t            last_r;
  earlier_t [1:0]      earlier;
  earlier_t [1:0]      own;
  logic     [1:0]      empty;

  logic     [1:0]      long_exit;
  logic     [1:0]      actual_write;
  logic     [1:0]      flips;
  logic     [1:0]      replace;
  logic     [1:0]      replace_write;
  slot_t    [1:0]      alt_slot;
  logic     [1:0][2:0] alt_provider;
  logic     [1:0][2:0] alt_counter;

  // What a later block needs of each retired block
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      empty[k] = i_retire[k].nslots == '0;
      own[k].valid = i_retire[k].valid;
      own[k].start = i_retire[k].start;
      own[k].upd = i_exit_upd[k];
      own[k].btb_hit = i_retire[k].btb_hit;
      own[k].btb_way = i_retire[k].btb_way;
      own[k].second_target = i_retire[k].pred_second_target;
      own[k].sel_key = sel_key_of(
        i_retire[k].start[22:2],
        i_retire[k].snap.fold_idx[SEL_HIST_FOLD][SEL_IDX_W-1:0],
        i_retire[k].snap.phist[SEL_IDX_W-1:0],
        i_retire[k].pred_dir.link
      );
    end
    earlier[0] = last_r;
    earlier[1] = empty[0] ? last_r : own[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_r <= '0;
    else if (i_accept && i_retire[1].valid && !empty[1]) last_r <= own[1];
    else if (i_accept && i_retire[0].valid && !empty[0]) last_r <= own[0];
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      // Second-block target from B's actual exit. An indirect exit has no fixed target to
      // remember, and its select code gives no second block.
      long_exit[k] = i_exit_upd[k].taken &&
          (i_exit_type[k] inside {SLOT_CALL, SLOT_JUMP, SLOT_COND_LONG});
      actual_write[k] = earlier[k].valid && i_retire[k].valid && !empty[k] &&
          earlier[k].btb_hit && long_exit[k] &&
          (i_retire[k].next != earlier[k].second_target);

      // B's alternate outcome happened and its counter turns with it
      alt_slot[k] = i_retire[k].alt.slot;
      alt_provider[k] = i_retire[k].pred_dir.provider[alt_slot[k]];
      alt_counter[k] = i_retire[k].pred_dir.prov_ctr[alt_slot[k]];
      if (alt_provider[k] == '0) begin
        flips[k] = alt_counter[k] == (i_retire[k].alt.taken ? 3'd1 : 3'd2);
      end else begin
        flips[k] = alt_counter[k] == (i_retire[k].alt.taken ? 3'd3 : 3'd4);
      end
      replace[k] = earlier[k].valid && i_retire[k].valid && !empty[k] && i_retire[k].alt.valid &&
          i_retire[k].alt_hit && flips[k];
      replace_write[k] = replace[k] && (i_retire[k].alt.repl.code == SEL_LONG) &&
          earlier[k].btb_hit && (i_retire[k].alt.repl_next != earlier[k].second_target);

      // Both hold when the alternate was a taken long conditional. The actual target wins, since
      // B's own update makes it B's long target and so the next start that P2 will predict.
      o_second[k] = '0;
      o_second[k].valid = actual_write[k] || replace_write[k];
      o_second[k].start = earlier[k].start;
      o_second[k].hit = 1'b1;
      o_second[k].way = earlier[k].btb_way;
      o_second[k].second_valid = 1'b1;
      o_second[k].second_target = actual_write[k] ? i_retire[k].next : i_retire[k].alt.repl_next;

      o_sel[k].valid = replace[k];
      o_sel[k].key = earlier[k].sel_key;
      // A replacement gives no second block until a P2 fill finds the same code
      o_sel[k].entry = i_retire[k].alt.repl;
      o_sel[k].entry.valid = 1'b0;
      o_sel[k].entry.tag = sel_tag_of(earlier[k].start[19:5], earlier[k].upd);
    end

    // A loop block retiring twice in a cycle asks twice for one write, so the later one is kept
    if (o_second[1].valid && (o_second[1].start == o_second[0].start) &&
        (o_second[1].second_target == o_second[0].second_target)) begin
      o_second[0].valid = 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  for (genvar k = 0; k < 2; k++) begin : g_check
    a_alt_hit_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
        (i_retire[k].valid && i_retire[k].alt_hit) |-> i_retire[k].alt.valid)
    else $error("lk_hist_updq_pair: alternate outcome hit without an alternate");

    a_sel_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_sel[k].valid |->
        (o_sel[k].entry.tag == sel_tag_of(
        earlier[k].start[19:5], earlier[k].upd
    )) && (o_sel[k].entry.tag != '0) && (o_sel[k].entry.conf == '0))
    else
      $error(
          "lk_hist_updq_pair: select replacement of %h with tag %h count %0d",
          earlier[k].start,
          o_sel[k].entry.tag,
          o_sel[k].entry.conf
      );
  end
`endif

endmodule
