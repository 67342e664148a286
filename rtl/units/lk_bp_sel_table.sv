// Select tables, kept in eight banks of two one-port RAM copies (one copy per
// block of the pair). A bank holds the rows of every table whose low three row
// bits equal its number, so lookups of one table under different histories
// spread over the banks. Writes wait in a small buffer and drain into a bank in
// a cycle in which no lookup needs that bank's RAM. A lookup takes a buffered
// entry of its key over the RAM, so it sees every write made before the cycle
// it was issued in.
module lk_bp_sel_table
  import lk_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic       [1:0] i_rd_valid,
    input  sel_key_t   [1:0] i_rd_key,
    output sel_entry_t [1:0] o_rd_entry,
    input  sel_write_t       i_write,
    input  sel_write_t       i_upd,
    input  walk_t            i_walk,
    output logic             o_hold
);

  localparam int COPIES = 2;
  localparam int BANKS = 8;
  localparam int BANK_W = 3;
  localparam int BANK_ADDR_W = SEL_TABLE_W + SEL_IDX_W - BANK_W;
  localparam int BANK_ROWS = 1 << BANK_ADDR_W;
  localparam int PEND = 8;
  localparam int PEND_W = $clog2(PEND);
  localparam int CNT_W = PEND_W + 1;
  localparam int HOLD_AT = 3;
  localparam int FORCE_AT = 5;
  localparam int ENTRY_W = $bits(sel_entry_t);
  localparam int INCOMING = 2;

  typedef struct packed {
    logic       valid;
    sel_key_t   key;
    sel_entry_t entry;
  } pend_t;

  function automatic logic [BANK_ADDR_W-1:0] bank_addr_of(sel_key_t key);
    return {key.table_id, key.row[SEL_IDX_W-1:BANK_W]};
  endfunction

  pend_t [    PEND-1:0] pend_r;
  pend_t [INCOMING-1:0] incoming_r;

  // Writes of one cycle wait a cycle before a lookup compares against them, so
  // a lookup issued in the cycle of a write does not see it. On one key the P2
  // write is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      incoming_r <= '0;
    end else begin
      incoming_r[0].valid <= i_write.valid;
      incoming_r[1].valid <= i_upd.valid && !(i_write.valid && (i_write.key == i_upd.key));
    end
    incoming_r[0].key   <= i_write.key;
    incoming_r[0].entry <= i_write.entry;
    incoming_r[1].key   <= i_upd.key;
    incoming_r[1].entry <= i_upd.entry;
  end

  // A lookup of the key its copy read in the cycle before needs no RAM read:
  // the entry it returned is kept, and the buffer compare adds every write
  // made since.
  sel_key_t   [COPIES-1:0]             rd_key_r;
  logic       [COPIES-1:0][BANK_W-1:0] rd_bank_r;
  logic       [COPIES-1:0]             rd_valid_r;
  logic       [COPIES-1:0]             rd_repeat_r;
  logic       [COPIES-1:0]             ram_read_r;
  logic       [ BANKS-1:0]             drain_r;
  logic                                walk_write_r;
  logic       [COPIES-1:0]             rd_killed;
  logic       [COPIES-1:0]             rd_covered;
  sel_entry_t [COPIES-1:0]             rd_covered_entry_r;
  sel_entry_t [COPIES-1:0]             rd_last_r;
  logic       [COPIES-1:0][BANK_W-1:0] rd_bank;
  logic       [COPIES-1:0]             rd_repeat;
  logic       [COPIES-1:0]             ram_read;

  for (genvar k = 0; k < COPIES; k++) begin : g_repeat
    assign rd_bank[k]   = i_rd_key[k].row[BANK_W-1:0];
    assign rd_repeat[k] = rd_valid_r[k] && !rd_killed[k] && (i_rd_key[k] == rd_key_r[k]);
    assign ram_read[k]  = i_rd_valid[k] && !rd_repeat[k];
  end

  // Drain candidate of each bank: its lowest buffered entry
  logic     [BANKS-1:0]             cand_valid;
  logic     [BANKS-1:0][PEND_W-1:0] cand_idx;
  sel_key_t [BANKS-1:0]             cand_key;
  logic     [BANKS-1:0]             bank_busy;
  logic     [BANKS-1:0]             drain;
  logic     [ PEND-1:0]             drained;

  always_comb begin
    cand_valid = '0;
    cand_idx   = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int e = PEND - 1; e >= 0; e--) begin
        if (pend_r[e].valid && (pend_r[e].key.row[BANK_W-1:0] == BANK_W'(b))) begin
          cand_valid[b] = 1'b1;
          cand_idx[b]   = PEND_W'(e);
        end
      end
      cand_key[b] = pend_r[cand_idx[b]].key;
    end
  end

  // A bank drains when no lookup reads its RAM, or when the lookups that do
  // want the very entry drained, which they then take from the buffer. The
  // lookup keys arrive late, so each is compared with every bank's candidate
  // and every buffered key at once, and no late key selects a candidate.
  logic [PEND-1:0] entry_cand;
  logic [PEND-1:0] entry_busy;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_busy[b] = 1'b0;
      for (int k = 0; k < COPIES; k++) begin
        bank_busy[b] = bank_busy[b] ||
            (ram_read[k] && (rd_bank[k] == BANK_W'(b)) && (i_rd_key[k] != cand_key[b]));
      end
      drain[b] = cand_valid[b] && !i_walk.valid && !bank_busy[b];
    end
  end

  always_comb begin
    for (int e = 0; e < PEND; e++) begin
      entry_cand[e] = pend_r[e].valid && (cand_idx[pend_r[e].key.row[BANK_W-1:0]] == PEND_W'(e));
      entry_busy[e] = 1'b0;
      for (int k = 0; k < COPIES; k++) begin
        entry_busy[e] = entry_busy[e] || (ram_read[k] &&
            (rd_bank[k] == pend_r[e].key.row[BANK_W-1:0]) && (i_rd_key[k] != pend_r[e].key));
      end
      drained[e] = entry_cand[e] && !i_walk.valid && !entry_busy[e];
    end
  end

  // Buffer update: drained entries leave, incoming writes merge by key or take
  // a free entry
  pend_t [PEND-1:0] pend_nxt;
  logic             overflow;

  // A new write takes an entry free at the start of the cycle, so that the
  // drain decision, which waits for the lookup keys, only clears valid bits.
  always_comb begin
    logic [PEND-1:0] taken;
    taken = '0;
    pend_nxt = pend_r;
    overflow = 1'b0;
    for (int e = 0; e < PEND; e++) begin
      if (drained[e]) pend_nxt[e].valid = 1'b0;
    end
    for (int w = 0; w < INCOMING; w++) begin
      logic placed;
      placed = 1'b0;
      if (incoming_r[w].valid) begin
        for (int e = 0; e < PEND; e++) begin
          if (pend_r[e].valid && (pend_r[e].key == incoming_r[w].key)) begin
            pend_nxt[e].valid = 1'b1;
            pend_nxt[e].entry = incoming_r[w].entry;
            placed = 1'b1;
          end
        end
        for (int e = 0; e < PEND; e++) begin
          if (!placed && !pend_r[e].valid && !taken[e]) begin
            pend_nxt[e] = incoming_r[w];
            taken[e] = 1'b1;
            placed = 1'b1;
          end
        end
        if (!placed) overflow = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_nxt;
    end
  end

  // Fill level, from registers alone
  logic [CNT_W-1:0] pend_count;
  logic [CNT_W-1:0] hold_count;

  always_comb begin
    pend_count = '0;
    for (int e = 0; e < PEND; e++) pend_count = pend_count + CNT_W'(pend_r[e].valid);
  end

  // The hold counts the incoming writes too, because they land whatever it decides, and it also
  // stops the update queue's writes in its own cycle. A cycle without the hold then has at most
  // HOLD_AT - 1 writes buffered or incoming. After it come the P2 writes of the lookups in P1, in
  // P2 and of that cycle, the one update-queue write of that cycle, and a restart read and restart
  // pair, which ignore the hold. A redirect drops the P2 writes of its cycle and the next, and a
  // bank drains an entry in every held cycle in which no restart reads it. So a restart read or
  // restart pair meets at most HOLD_AT + 1 writes in the buffer.
  always_comb begin
    hold_count = pend_count;
    for (int w = 0; w < INCOMING; w++) hold_count = hold_count + CNT_W'(incoming_r[w].valid);
  end

  assign o_hold = hold_count >= CNT_W'(HOLD_AT);

  // RAM banks, cleared by the walk
  logic                                           walk_write;
  logic [BANKS-1:0]                               bank_we;
  logic [BANKS-1:0][BANK_ADDR_W-1:0]              bank_wr_addr;
  logic [BANKS-1:0][    ENTRY_W-1:0]              bank_wr_data;
  logic [BANKS-1:0][     COPIES-1:0]              bank_re;
  logic [BANKS-1:0][     COPIES-1:0]              bank_take;
  logic [BANKS-1:0][     COPIES-1:0][ENTRY_W-1:0] bank_rd_data;

  assign walk_write = i_walk.valid && (i_walk.row < WALK_ROW_W'(BANK_ROWS));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_we[b] = walk_write || drain[b];
    assign bank_wr_addr[b] = walk_write ? i_walk.row[BANK_ADDR_W-1:0] : bank_addr_of(cand_key[b]);
    assign bank_wr_data[b] = walk_write ? '0 : pend_r[cand_idx[b]].entry;

    // A RAM read keeps its address through a drain of its bank, because the drain then writes the
    // very row it reads, and no read goes in the walk
    for (genvar k = 0; k < COPIES; k++) begin : g_copy
      assign bank_take[b][k] = ram_read[k] && (rd_bank[k] == BANK_W'(b));
      assign bank_re[b][k]   = bank_take[b][k] && !bank_we[b];
    end

    lk_ram_2copy #(
        .DEPTH(BANK_ROWS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (bank_re[b]),
        .i_rd_take(bank_take[b]),
        .i_rd_addr({bank_addr_of(i_rd_key[1]), bank_addr_of(i_rd_key[0])}),
        .i_wr_en  (bank_we[b]),
        .i_wr_addr(bank_wr_addr[b]),
        .i_wr_data(bank_wr_data[b]),
        .o_rd_data(bank_rd_data[b])
    );
  end

  // Read data: the buffered entry of the key, else the drained, kept or RAM
  // entry. A RAM read whose bank drained took the drained entry, because a
  // bank only drains when every read of it wants that entry, and a read in a
  // walk write is lost. Both are decided in the cycle after the read from
  // registers, since the lookup key arrives too late to decide them before
  // the edge.
  for (genvar k = 0; k < COPIES; k++) begin : g_covered
    assign rd_covered[k] = ram_read_r[k] && drain_r[rd_bank_r[k]];
    assign rd_killed[k]  = ram_read_r[k] && walk_write_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r   <= '0;
      rd_repeat_r  <= '0;
      ram_read_r   <= '0;
      drain_r      <= '0;
      walk_write_r <= 1'b0;
    end else begin
      rd_valid_r   <= i_rd_valid;
      rd_repeat_r  <= rd_repeat & i_rd_valid;
      ram_read_r   <= ram_read;
      drain_r      <= drain;
      walk_write_r <= walk_write;
    end
    for (int k = 0; k < COPIES; k++) begin
      rd_covered_entry_r[k] <= pend_r[cand_idx[rd_bank[k]]].entry;
    end
    rd_key_r  <= i_rd_key;
    rd_bank_r <= rd_bank;
    rd_last_r <= o_rd_entry;
  end

  always_comb begin
    for (int k = 0; k < COPIES; k++) begin
      o_rd_entry[k] = sel_entry_t'(bank_rd_data[rd_bank_r[k]][k]);
      if (rd_repeat_r[k]) o_rd_entry[k] = rd_last_r[k];
      if (rd_covered[k]) o_rd_entry[k] = rd_covered_entry_r[k];
      for (int e = 0; e < PEND; e++) begin
        if (pend_r[e].valid && (pend_r[e].key == rd_key_r[k])) o_rd_entry[k] = pend_r[e].entry;
      end
      if (!rd_valid_r[k] || rd_killed[k]) o_rd_entry[k] = '0;
    end
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) !overflow)
  else $error("lk_bp_sel_table: write buffer overflow");

  // A lookup that keeps a waiting write out of its bank meets at most HOLD_AT - 1 writes when it
  // goes without the hold, and a restart read or restart pair in the hold at most HOLD_AT + 1 =
  // FORCE_AT - 1, since the update queue writes only in cycles without the hold.
  // dv/scripts/sel_hold_bound.py searches this bound over every state of one bank.
  a_no_forced_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) |(cand_valid & bank_busy) |->
      pend_count < CNT_W'(FORCE_AT))
  else $error("lk_bp_sel_table: %0d buffered writes while a lookup holds a bank", pend_count);

  // The update queue waits while the hold is set, which the bound above needs
  a_upd_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_hold |-> !i_upd.valid)
  else $error("lk_bp_sel_table: update-queue select write while the hold is set");

  a_keys_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) pend_unique(pend_r))
  else $error("lk_bp_sel_table: one key buffered twice");

  a_no_access_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_walk.valid |->
      !(i_write.valid || i_upd.valid || (i_rd_valid != '0)))
  else $error("lk_bp_sel_table: access during the reset walk");

  a_one_drain_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) $countones(
      drained
  ) == $countones(
      drain
  ))
  else $error("lk_bp_sel_table: drained entries and banks disagree");

  c_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) o_hold);

  c_hold_deep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) pend_count >= CNT_W'(FORCE_AT));

  c_covered_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) rd_covered != '0);

  // The read a drain covers wants the drained entry
  a_covered_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) ram_read[0] && drain[rd_bank[0]] |->
      i_rd_key[0] == cand_key[rd_bank[0]])
  else $error("lk_bp_sel_table: bank %0d drained under a read of another key", rd_bank[0]);

  a_covered_key_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) ram_read[1] && drain[rd_bank[1]] |->
      i_rd_key[1] == cand_key[rd_bank[1]])
  else $error("lk_bp_sel_table: bank %0d drained under a read of another key", rd_bank[1]);

  c_repeat_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) (rd_repeat & i_rd_valid) != '0);

  function automatic logic pend_unique(pend_t [PEND-1:0] pend);
    for (int a = 0; a < PEND; a++) begin
      for (int b = a + 1; b < PEND; b++) begin
        if (pend[a].valid && pend[b].valid && (pend[a].key == pend[b].key)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
