// Reference model of the predictor tables: base counters, target array, indirect table
package lk_pred_model;
  import lk_pkg::*;

  localparam int BASE_ENTRIES = BASE_ROWS * BASE_PER_ROW;

  // Expected prediction of one lookup. The long target of a fresh target-array entry is only
  // defined once an update wrote it, so next is left unchecked when the exit depends on one
  // that was never written.
  typedef struct {
    pred_block_t blk;
    bit          next_known;
  } pred_expect_t;

  typedef struct packed {
    logic                             valid;
    logic [BTB_TAG_W-1:0]             tag;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    pc_t                              long_target;
    slot_t                            long_slot;
    logic                             long_known;
  } btb_entry_t;

  typedef struct packed {
    logic                 valid;
    logic [IND_TAG_W-1:0] tag;
    pc_t                  target;
  } ind_entry_t;

  // Index and tag functions
  function automatic int unsigned block_slots(pc_t start);
    if (start[11:5] != 7'h7f) return SLOTS;
    return SLOTS - int'(start[4:1]);
  endfunction

  function automatic logic [11:0] base_index(pc_t start);
    return start[12:1] ^ start[24:13];
  endfunction

  function automatic logic [BTB_SET_W-1:0] btb_set(pc_t start);
    return start[10:1] ^ start[20:11];
  endfunction

  function automatic logic [BTB_TAG_W-1:0] btb_tag(pc_t start);
    return start[22:11] ^ start[34:23];
  endfunction

  function automatic logic [IND_IDX_W-1:0] ind_index(pc_t start, logic [PHIST_W-1:0] phist);
    return start[9:1] ^ start[18:10] ^ phist[8:0] ^ phist[17:9];
  endfunction

  function automatic logic [IND_TAG_W-1:0] ind_tag(pc_t start, logic [PHIST_W-1:0] phist);
    return start[28:19] ^ phist[31:22];
  endfunction

  class pred_tables;
    logic        [    SLOTS-1:0][1:0] base        [BASE_ENTRIES];
    btb_entry_t                       btb         [    BTB_SETS] [BTB_WAYS];
    ind_entry_t                       ind         [    IND_ROWS];
    logic        [BTB_WAY_W-1:0]      alloc_count;

    // Counts of applied operations
    int unsigned                      dir_updates;
    int unsigned                      btb_merges;
    int unsigned                      btb_allocs;
    int unsigned                      btb_victims;
    int unsigned                      ind_updates;

    function new();
      reset();
    endfunction

    // Reset and walk contents
    function void reset();
      for (int i = 0; i < BASE_ENTRIES; i++) begin
        for (int s = 0; s < SLOTS; s++) base[i][s] = 2'd1;
      end
      for (int set = 0; set < BTB_SETS; set++) begin
        for (int way = 0; way < BTB_WAYS; way++) btb[set][way] = '0;
      end
      for (int i = 0; i < IND_ROWS; i++) ind[i] = '0;
      alloc_count = '0;
    endfunction

    function void apply_dir(dir_update_t upd);
      logic [11:0] idx;
      if (!upd.valid) return;
      idx = base_index(upd.start);
      for (int s = 0; s < SLOTS; s++) begin
        if (upd.cond[s]) begin
          if (upd.taken[s] && base[idx][s] != 2'd3) base[idx][s] = base[idx][s] + 2'd1;
          if (!upd.taken[s] && base[idx][s] != 2'd0) base[idx][s] = base[idx][s] - 2'd1;
        end
      end
      dir_updates++;
    endfunction

    function void apply_btb(btb_update_t upd);
      logic       [BTB_SET_W-1:0] set;
      logic       [BTB_TAG_W-1:0] tag;
      btb_entry_t                 entry;
      int                         way;
      if (!upd.valid) return;
      set = btb_set(upd.start);
      tag = btb_tag(upd.start);

      // Merge into the way the lookup hit
      if (upd.hit && btb[set][upd.way].valid && btb[set][upd.way].tag == tag) begin
        entry = btb[set][upd.way];
        for (int s = 0; s < SLOTS; s++) begin
          if (upd.known[s]) begin
            entry.types[s]   = upd.types[s];
            entry.offsets[s] = upd.offsets[s];
          end
        end
        if (upd.long_valid) begin
          entry.long_target = upd.long_target;
          entry.long_slot   = upd.long_slot;
          entry.long_known  = 1'b1;
        end
        btb[set][upd.way] = entry;
        btb_merges++;
        return;
      end

      // Allocate: lowest invalid way, else the rotating victim
      way = -1;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (!btb[set][w].valid) way = w;
      end
      if (way < 0) begin
        way = int'(alloc_count);
        alloc_count = alloc_count + 1'b1;
        btb_victims++;
      end
      entry       = '0;
      entry.valid = 1'b1;
      entry.tag   = tag;
      for (int s = 0; s < SLOTS; s++) begin
        entry.types[s]   = upd.known[s] ? upd.types[s] : SLOT_NONE;
        entry.offsets[s] = upd.known[s] ? upd.offsets[s] : '0;
      end
      if (upd.long_valid) begin
        entry.long_target = upd.long_target;
        entry.long_slot   = upd.long_slot;
        entry.long_known  = 1'b1;
      end
      btb[set][way] = entry;
      btb_allocs++;
    endfunction

    function void apply_ind(ind_update_t upd);
      logic [IND_IDX_W-1:0] idx;
      if (!upd.valid) return;
      idx             = ind_index(upd.start, upd.phist);
      ind[idx].valid  = 1'b1;
      ind[idx].tag    = ind_tag(upd.start, upd.phist);
      ind[idx].target = upd.target;
      ind_updates++;
    endfunction

    // Full prediction of one block
    function pred_expect_t lookup(pc_t start, hist_snap_t snap, logic [1:0] clear_slots,
                                  logic pred_enable, ras_top_t ras_top);
      pred_expect_t                      result;
      pred_block_t                       blk;
      logic         [BTB_SET_W-1:0]      set;
      logic         [BTB_TAG_W-1:0]      tag;
      logic         [IND_IDX_W-1:0]      ind_idx;
      btb_entry_t                        entry;
      int                                hit_way;
      int unsigned                       nslots;
      int                                exit_slot;
      int unsigned                       nt_count;
      logic         [    SLOTS-1:0][1:0] ctr;
      pc_t                               target;
      bit                                target_known;

      nslots = block_slots(start);
      set = btb_set(start);
      tag = btb_tag(start);
      hit_way = -1;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (btb[set][w].valid && btb[set][w].tag == tag) hit_way = w;
      end
      entry = (hit_way >= 0) ? btb[set][hit_way] : '0;
      ctr = base[base_index(start)];
      ind_idx = ind_index(start, snap.phist);

      blk = '0;
      blk.valid = 1'b1;
      blk.start = start;
      blk.nslots = SLOT_CNT_W'(nslots);
      blk.ctr = ctr;
      blk.btb_hit = (hit_way >= 0);
      blk.btb_way = (hit_way >= 0) ? BTB_WAY_W'(hit_way) : '0;
      blk.ind_hit = ind[ind_idx].valid && ind[ind_idx].tag == ind_tag(start, snap.phist);
      blk.snap = snap;

      // Slot types as used
      for (int s = 0; s < SLOTS; s++) begin
        blk.types[s] = SLOT_NONE;
        if (pred_enable && hit_way >= 0 && s < int'(nslots) && s >= int'(clear_slots))
          blk.types[s] = entry.types[s];
      end

      // Exit: lowest taken slot
      exit_slot = -1;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (is_uncond(blk.types[s]) || (is_cond(blk.types[s]) && ctr[s] >= 2'd2)) exit_slot = s;
      end
      nt_count = 0;
      for (int s = 0; s < ((exit_slot >= 0) ? exit_slot : int'(nslots)); s++) begin
        if (is_cond(blk.types[s])) nt_count++;
      end

      target = start + pc_t'(2 * nslots);
      target_known = 1'b1;
      if (exit_slot >= 0) begin
        blk.exit_valid = 1'b1;
        blk.exit_slot = slot_t'(exit_slot);
        target = exit_target(
            start,
            exit_slot,
            blk.types[exit_slot],
            entry,
            blk.ind_hit,
            ind[ind_idx].target,
            ras_top,
            target_known
        );
        blk.ras_op = slot_ras_op(blk.types[exit_slot]);
      end
      blk.next = target;
      blk.upd.nt_count = SLOT_CNT_W'(nt_count);
      blk.upd.taken = (exit_slot >= 0);

      result.blk = blk;
      result.next_known = target_known;
      return result;
    endfunction

    // Target of the exit slot
    function pc_t exit_target(pc_t start, int slot, slot_type_e kind, btb_entry_t entry,
                              logic ind_hit, pc_t ind_target, ras_top_t ras_top, ref bit known);
      pc_t   half;
      line_t line;
      half  = start + pc_t'(2 * slot);
      line  = half[PC_W-1:LINE_OFF_W];
      known = 1'b1;
      case (kind)
        SLOT_COND_PREV: return {line - line_t'(1), entry.offsets[slot], 1'b0};
        SLOT_COND_SAME: return {line, entry.offsets[slot], 1'b0};
        SLOT_COND_NEXT: return {line + line_t'(1), entry.offsets[slot], 1'b0};
        SLOT_COND_NEXT2: return {line + line_t'(2), entry.offsets[slot], 1'b0};
        SLOT_RET, SLOT_CORET: return ras_top.top[0];
        SLOT_ICALL, SLOT_IJUMP: begin
          if (ind_hit) return ind_target;
          known = entry.long_known;
          return entry.long_target;
        end
        default: begin
          known = entry.long_known;
          return entry.long_target;
        end
      endcase
    endfunction

  endclass

endpackage
