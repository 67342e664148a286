// L0 pair predictor: 64 fully associative entries in flops
//
// The last block in P1, keyed with the select key of its pair, is compared against every key at
// once and the matching entry's pair goes out in the same cycle, which keeps the next pair in P0
// without a bubble. The key is formed from P0 and registered here, and lk_hist applies the P1
// valid, the redirect and the enable bit to the hit. A write replaces the entry holding the same
// key, or else the lowest invalid entry, or else the lowest entry not used since the used bits
// were last cleared. An entry whose claim P2 found right is confirmed and survives the next write
// to its key. Writes land at the clock edge, so a lookup in the write cycle sees the old contents.
// The pair of a write arrives late, so it waits a cycle in a staging register, from which a lookup
// of its entry reads it until it reaches the entry.
module lk_btb_l0
  import lk_pkg::*;
  import lk_l0_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  p0_lookup_t i_p0,
    input  p0_lookup_t i_p1,
    input  logic       i_enable,
    output l0_result_t o_l0,
    input  l0_write_t  i_write,
    input  logic       i_claim_used,
    input  logic       i_claim_ok
);

  localparam int KEY_W = PC_W - 1;

  typedef logic [KEY_W-1:0] key_t;

  // Entries
  logic     [L0_ENTRIES-1:0] valid_r;
  key_t     [L0_ENTRIES-1:0] key_r;
  l0_pair_t [L0_ENTRIES-1:0] pair_r;
  logic     [L0_ENTRIES-1:0] used_r;
  logic     [L0_ENTRIES-1:0] confirmed_r;

  // Lookup CAM
  // The lookup key is the second block of the pair when it is valid. The compare, OR-reduce and
  // AND-OR data mux are kept flat because this feeds the P0 mux on the L0 loop. The key register
  // copies the key of lk_hist's P1 register, which takes every P0 lookup that issues, so the CAM
  // starts at a register of this unit.
  key_t                      lookup_key_r;
  logic                      lookup_valid_r;
  logic     [L0_ENTRIES-1:0] lookup_match;
  l0_pair_t                  lookup_pair;
  pc_t                       p0_last_start;
  pc_t                       p0_key;
  pc_t                       p1_last_start;
  pc_t                       p1_key;

  assign p0_last_start = i_p0.blk_valid[1] ? i_p0.start[1] : i_p0.start[0];
  assign p0_key        = l0_key_of(p0_last_start, i_p0.pred_start[L0_PATH_W:1]);
  assign p1_last_start = i_p1.blk_valid[1] ? i_p1.start[1] : i_p1.start[0];
  assign p1_key        = l0_key_of(p1_last_start, i_p1.pred_start[L0_PATH_W:1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
    end else begin
      lookup_valid_r <= i_p0.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p0.valid) lookup_key_r <= p0_key[PC_W-1:1];
  end

  // Inputs outside the key. The P1 key is only compared with the register in simulation.
  logic unused_inputs;
  assign unused_inputs = ^{i_p0.clear_slots, i_p0.pred_valid, i_p0.pred_start[PC_W-1:L0_PATH_W+1],
                           i_p0.pred_start[0], i_p0.pred_upd, i_p0.sel_key, i_p0.sel_upd,
                           i_p0.blk_valid[0], p0_key[0], i_write.key[0], p1_key,
                           i_p1.clear_slots, i_p1.pred_valid, i_p1.pred_start[PC_W-1:L0_PATH_W+1],
                           i_p1.pred_start[0], i_p1.pred_upd, i_p1.sel_key, i_p1.sel_upd,
                           i_p1.blk_valid[0]};

  for (genvar e = 0; e < L0_ENTRIES; e++) begin : g_lookup
    assign lookup_match[e] = valid_r[e] && (key_r[e] == lookup_key_r);
  end

  // A match on the staged entry takes the staged pair
  logic     [L0_ENTRIES-1:0] stage_entry_r;
  l0_pair_t                  stage_pair_r;
  logic     [L0_ENTRIES-1:0] entry_match;
  logic                      stage_match;

  assign entry_match = lookup_match & ~stage_entry_r;
  assign stage_match = |(lookup_match & stage_entry_r);

  always_comb begin
    lookup_pair = stage_pair_r & {$bits(l0_pair_t) {stage_match}};
    for (int e = 0; e < L0_ENTRIES; e++) begin
      lookup_pair = lookup_pair | (pair_r[e] & {$bits(l0_pair_t) {entry_match[e]}});
    end
  end

  assign o_l0.hit  = lookup_valid_r && (|lookup_match);
  assign o_l0.pair = lookup_pair;

  // Write entry choice
  key_t                  write_key;
  logic [L0_ENTRIES-1:0] write_match;
  logic                  write_present;
  logic [L0_ENTRIES-1:0] write_made_mask;
  logic [L0_ENTRIES-1:0] victim_pool;
  logic [L0_ENTRIES-1:0] victim;

  assign write_key = i_write.key[PC_W-1:1];

  for (genvar e = 0; e < L0_ENTRIES; e++) begin : g_write_match
    assign write_match[e] = valid_r[e] && (key_r[e] == write_key);
  end

  assign write_present = |write_match;

  // Victim: lowest invalid entry, else lowest entry with its used bit clear, else entry 0
  assign victim_pool   = (&valid_r) ? ~used_r : ~valid_r;

  always_comb begin
    victim = '0;
    victim[0] = 1'b1;
    for (int e = L0_ENTRIES - 1; e >= 0; e--) begin
      if (victim_pool[e]) begin
        victim    = '0;
        victim[e] = 1'b1;
      end
    end
  end

  // A confirmed entry takes the write as its one strike and keeps its pair. The enables are
  // formed per entry, so the confirm bits add no reduce after the write compare.
  for (genvar e = 0; e < L0_ENTRIES; e++) begin : g_write_enable
    assign write_made_mask[e] = i_write.valid &&
        (write_match[e] ? !confirmed_r[e] : (!write_present && victim[e]));
  end

  // Entry that gave the claim now in P2, unless a write replaced it in the lookup cycle
  logic [L0_ENTRIES-1:0] claim_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_entry_r <= '0;
    end else begin
      claim_entry_r <= ((i_p1.valid && i_enable) ? lookup_match : '0) & ~write_made_mask;
    end
  end

  // Used bits: set by writes and by claims P2 takes up, cleared together in the cycle after the
  // last one is set
  logic [L0_ENTRIES-1:0] used_set;

  assign used_set = write_made_mask | (i_claim_used ? claim_entry_r : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      used_r <= '0;
    end else begin
      used_r <= ((&used_r) ? '0 : used_r) | used_set;
    end
  end

  // Confirm bits: set by a claim P2 found right, cleared by any write to the entry
  logic [L0_ENTRIES-1:0] confirm_set;
  logic [L0_ENTRIES-1:0] confirm_clear;

  assign confirm_set   = i_claim_ok ? claim_entry_r : '0;
  assign confirm_clear = (i_write.valid ? write_match : '0) | write_made_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      confirmed_r <= '0;
    end else begin
      confirmed_r <= (confirmed_r | confirm_set) & ~confirm_clear;
    end
  end

  // Valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_r | write_made_mask;
    end
  end

  // Keys, and pairs through the staging register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_entry_r <= '0;
    end else begin
      stage_entry_r <= write_made_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write.valid) stage_pair_r <= i_write.pair;
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < L0_ENTRIES; e++) begin
      if (write_made_mask[e]) key_r[e] <= write_key;
      if (stage_entry_r[e]) pair_r[e] <= stage_pair_r;
    end
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_lookup_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_p1.valid |-> $onehot0(
      lookup_match
  ))
  else $error("lk_btb_l0: key held by more than one entry on lookup");

  a_write_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_write.valid |-> $onehot0(
      write_match
  ))
  else $error("lk_btb_l0: key held by more than one entry on write");

  a_victim_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $onehot(victim))
  else $error("lk_btb_l0: victim choice not one entry");

  a_write_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $onehot0(
      write_made_mask
  ))
  else $error("lk_btb_l0: one write made to two entries");

  a_write_new_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_write.valid && !write_present |->
      $onehot(
      write_made_mask
  ))
  else $error("lk_btb_l0: write of a new key made nowhere");

  a_claim_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $onehot0(claim_entry_r))
  else $error("lk_btb_l0: claim from more than one entry");

  a_p1_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed)
      i_p1.valid |-> lookup_valid_r && (lookup_key_r == p1_key[PC_W-1:1]))
  else
    $error(
        "lk_btb_l0: lookup key %h, P1 holds key %h",
        $sampled(
            lookup_key_r
        ),
        $sampled(
            p1_key[PC_W-1:1]
        )
    );

  a_no_write_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_flush |-> !i_write.valid)
  else $error("lk_btb_l0: write during the walk");

  c_staged_pair_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) lookup_valid_r && stage_match);

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_write.valid |-> !$isunknown(
      i_write.key
  ))
  else $error("lk_btb_l0: write with an unknown key");
`endif

endmodule
