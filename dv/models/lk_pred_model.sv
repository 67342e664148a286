// Reference model of the predictor tables: direction tables, target array, indirect table
package lk_pred_model;
  import lk_pkg::*;

  localparam int BASE_ENTRIES = BASE_ROWS * BASE_PER_ROW;
  localparam int FOLD_TAG2_W = TAGE_TAG_W - 1;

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

  typedef struct packed {
    logic [TAGE_TAG_W-1:0] tag;
    logic [SLOTS-1:0]      v;
    logic [SLOTS-1:0][2:0] c;
    logic [1:0]            u;
  } tage_entry_t;

  // The base row and the four tagged entries one block reads
  typedef struct {
    logic [SLOTS-1:0][1:0]  base;
    tage_entry_t            entry[TAGE_TABLES];
    logic [TAGE_IDX_W-1:0]  idx[TAGE_TABLES];
    logic [TAGE_TAG_W-1:0]  tag[TAGE_TABLES];
    logic [TAGE_TABLES-1:0] tag_hit;
  } dir_rows_t;

  // Index and tag functions
  function automatic int unsigned block_slots(pc_t start);
    if (start[11:5] != 7'h7f) return SLOTS;
    return SLOTS - int'(start[4:1]);
  endfunction

  function automatic logic [11:0] base_index(pc_t start);
    return start[12:1] ^ start[24:13];
  endfunction

  function automatic logic [TAGE_IDX_W-1:0] tage_index(pc_t start, hist_snap_t snap, int t);
    return start[10:1] ^ start[20:11] ^ snap.fold_idx[t];
  endfunction

  function automatic logic [TAGE_TAG_W-1:0] tage_tag(pc_t start, hist_snap_t snap, int t);
    return start[9:1] ^ start[29:21] ^ snap.fold_tag[t] ^ {snap.fold_tag2[t], 1'b0};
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

  // Folded history: the newest `length` bits cut into `width`-bit chunks from bit 0 up and
  // XORed, the last chunk holding what is left
  function automatic logic [15:0] fold_history(logic [GHIST_BUF-1:0] ghist, int length, int width);
    logic [15:0] result;
    logic [15:0] chunk;
    result = '0;
    for (int base = 0; base < length; base += width) begin
      chunk = '0;
      for (int b = 0; b < width && base + b < length; b++) chunk[b] = ghist[base+b];
      result ^= chunk;
    end
    return result;
  endfunction

  // Whether a retired block's outcome changes a direction table by what its lookup saw
  function automatic bit dir_update_due(logic [SLOTS-1:0] cond, logic [SLOTS-1:0] taken,
                                        dir_pred_t dir);
    for (int s = 0; s < SLOTS; s++) begin
      int   p;
      logic o;
      logic prov_pred;
      if (!cond[s]) continue;
      o = taken[s];
      p = int'(dir.provider[s]);
      if (dir.taken[s] != o) return 1'b1;
      if (p == 0) begin
        if (dir.prov_ctr[s][1:0] != (o ? 2'd3 : 2'd0)) return 1'b1;
      end else if (p <= TAGE_TABLES) begin
        if (dir.prov_ctr[s] != (o ? 3'd7 : 3'd0)) return 1'b1;
        prov_pred = dir.prov_ctr[s] >= 3'd4;
        if (prov_pred != dir.alt_taken[s]) begin
          if (prov_pred == o && dir.u[p-1] != 2'd3) return 1'b1;
          if (prov_pred != o && dir.u[p-1] != 2'd0) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  class pred_tables;
    logic        [    SLOTS-1:0][1:0] base           [BASE_ENTRIES];
    tage_entry_t                      tage           [ TAGE_TABLES] [TAGE_ROWS];
    btb_entry_t                       btb            [    BTB_SETS] [ BTB_WAYS];
    ind_entry_t                       ind            [    IND_ROWS];
    logic        [BTB_WAY_W-1:0]      alloc_count;

    // Counts of applied operations
    int unsigned                      dir_updates;
    int unsigned                      btb_merges;
    int unsigned                      btb_tag_merges;
    int unsigned                      btb_allocs;
    int unsigned                      btb_victims;
    int unsigned                      ind_updates;

    // Tagged-table activity, per table
    int unsigned                      tage_provided  [ TAGE_TABLES];
    int unsigned                      tage_allocs    [ TAGE_TABLES];
    int unsigned                      tage_merges    [ TAGE_TABLES];
    int unsigned                      tage_u_up      [ TAGE_TABLES];
    int unsigned                      tage_u_down    [ TAGE_TABLES];
    int unsigned                      tage_aged      [ TAGE_TABLES];
    int unsigned                      tage_alt_used;
    int unsigned                      tage_no_alloc;

    function new();
      foreach (tage_provided[t]) begin
        tage_provided[t] = 0;
        tage_allocs[t]   = 0;
        tage_merges[t]   = 0;
        tage_u_up[t]     = 0;
        tage_u_down[t]   = 0;
        tage_aged[t]     = 0;
      end
      tage_alt_used = 0;
      tage_no_alloc = 0;
      dir_updates = 0;
      btb_merges = 0;
      btb_tag_merges = 0;
      btb_allocs = 0;
      btb_victims = 0;
      ind_updates = 0;
      reset();
    endfunction

    // Reset and walk contents
    function void reset();
      for (int i = 0; i < BASE_ENTRIES; i++) begin
        for (int s = 0; s < SLOTS; s++) base[i][s] = 2'd1;
      end
      for (int t = 0; t < TAGE_TABLES; t++) begin
        for (int i = 0; i < TAGE_ROWS; i++) tage[t][i] = '0;
      end
      for (int set = 0; set < BTB_SETS; set++) begin
        for (int way = 0; way < BTB_WAYS; way++) btb[set][way] = '0;
      end
      for (int i = 0; i < IND_ROWS; i++) ind[i] = '0;
      alloc_count = '0;
    endfunction

    // Direction tables
    function dir_rows_t read_dir(pc_t start, hist_snap_t snap);
      dir_rows_t rows;
      rows.base = base[base_index(start)];
      for (int t = 0; t < TAGE_TABLES; t++) begin
        rows.idx[t]     = tage_index(start, snap, t);
        rows.tag[t]     = tage_tag(start, snap, t);
        rows.entry[t]   = tage[t][rows.idx[t]];
        rows.tag_hit[t] = rows.entry[t].tag == rows.tag[t];
      end
      return rows;
    endfunction

    // Provider of a slot (0 base, t+1 for table t), and the alternate below a given table
    function int find_below(dir_rows_t rows, int s, int below);
      for (int t = below - 1; t >= 1; t--) begin
        if (rows.tag_hit[t-1] && rows.entry[t-1].v[s]) return t;
      end
      return 0;
    endfunction

    function logic table_pred(dir_rows_t rows, int s, int t);
      if (t == 0) return rows.base[s] >= 2'd2;
      return rows.entry[t-1].c[s] >= 3'd4;
    endfunction

    function dir_pred_t predict_dir(dir_rows_t rows);
      dir_pred_t dir;
      dir = '0;
      for (int s = 0; s < SLOTS; s++) begin
        int p;
        int a;
        p = find_below(rows, s, TAGE_TABLES + 1);
        a = (p > 0) ? find_below(rows, s, p) : 0;
        dir.provider[s] = 3'(p);
        dir.prov_ctr[s] = (p > 0) ? rows.entry[p-1].c[s] : {1'b0, rows.base[s]};
        dir.alt_taken[s] = table_pred(rows, s, a);
        dir.taken[s] = table_pred(rows, s, p);
        if (p > 0 && rows.entry[p-1].c[s] inside {3'd3, 3'd4} && rows.entry[p-1].u == 2'd0)
          dir.taken[s] = dir.alt_taken[s];
      end
      for (int t = 0; t < TAGE_TABLES; t++) begin
        dir.tag_hit[t] = rows.tag_hit[t];
        dir.u[t] = rows.tag_hit[t] ? rows.entry[t].u : 2'd0;
      end
      return dir;
    endfunction

    // Read-modify-write of one direction update: counter and u steps per slot, then one
    // allocation
    function void apply_dir(dir_update_t upd);
      dir_rows_t rows;
      int        prov       [SLOTS];
      int        alloc_slot;
      if (!upd.valid) return;
      rows = read_dir(upd.start, upd.snap);

      for (int s = 0; s < SLOTS; s++) begin
        int   p;
        int   a;
        logic o;
        logic prov_pred;
        p = find_below(rows, s, TAGE_TABLES + 1);
        prov[s] = p;
        if (!upd.cond[s]) continue;
        a = (p > 0) ? find_below(rows, s, p) : 0;
        o = upd.taken[s];
        prov_pred = table_pred(rows, s, p);
        if (p == 0) begin
          if (o && rows.base[s] != 2'd3) rows.base[s] = rows.base[s] + 2'd1;
          if (!o && rows.base[s] != 2'd0) rows.base[s] = rows.base[s] - 2'd1;
        end else begin
          if (o && rows.entry[p-1].c[s] != 3'd7) rows.entry[p-1].c[s] = rows.entry[p-1].c[s] + 3'd1;
          if (!o && rows.entry[p-1].c[s] != 3'd0)
            rows.entry[p-1].c[s] = rows.entry[p-1].c[s] - 3'd1;
          if (prov_pred != table_pred(rows, s, a)) begin
            if (prov_pred == o && rows.entry[p-1].u != 2'd3) begin
              rows.entry[p-1].u = rows.entry[p-1].u + 2'd1;
              tage_u_up[p-1]++;
            end
            if (prov_pred != o && rows.entry[p-1].u != 2'd0) begin
              rows.entry[p-1].u = rows.entry[p-1].u - 2'd1;
              tage_u_down[p-1]++;
            end
          end
        end
      end

      alloc_slot = -1;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (upd.cond[s] && upd.pred_taken[s] != upd.taken[s]) alloc_slot = s;
      end
      if (alloc_slot >= 0 && prov[alloc_slot] < TAGE_TABLES) begin
        int s;
        int merge_t;
        int fresh_t;
        s = alloc_slot;
        merge_t = -1;
        fresh_t = -1;
        for (int t = TAGE_TABLES - 1; t >= prov[s]; t--) begin
          if (rows.tag_hit[t]) merge_t = t;
          if (rows.entry[t].u == 2'd0) fresh_t = t;
        end
        if (merge_t >= 0) begin
          rows.entry[merge_t].v[s] = 1'b1;
          rows.entry[merge_t].c[s] = upd.taken[s] ? 3'd4 : 3'd3;
          tage_merges[merge_t]++;
        end else if (fresh_t >= 0) begin
          rows.entry[fresh_t]      = '0;
          rows.entry[fresh_t].tag  = rows.tag[fresh_t];
          rows.entry[fresh_t].v[s] = 1'b1;
          rows.entry[fresh_t].c[s] = upd.taken[s] ? 3'd4 : 3'd3;
          tage_allocs[fresh_t]++;
        end else begin
          for (int t = prov[s]; t < TAGE_TABLES; t++) begin
            rows.entry[t].u = rows.entry[t].u - 2'd1;
            tage_aged[t]++;
          end
          tage_no_alloc++;
        end
      end

      base[base_index(upd.start)] = rows.base;
      for (int t = 0; t < TAGE_TABLES; t++) tage[t][rows.idx[t]] = rows.entry[t];
      dir_updates++;
    endfunction

    // Target array: merge into the way that holds the tag, else allocate
    function void apply_btb(btb_update_t upd);
      logic       [BTB_SET_W-1:0] set;
      logic       [BTB_TAG_W-1:0] tag;
      btb_entry_t                 entry;
      int                         way;
      if (!upd.valid) return;
      set = btb_set(upd.start);
      tag = btb_tag(upd.start);

      way = -1;
      if (upd.hit && btb[set][upd.way].valid && btb[set][upd.way].tag == tag) begin
        way = int'(upd.way);
      end else begin
        for (int w = BTB_WAYS - 1; w >= 0; w--) begin
          if (btb[set][w].valid && btb[set][w].tag == tag) way = w;
        end
        if (way >= 0) btb_tag_merges++;
      end

      if (way >= 0) begin
        entry = btb[set][way];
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
        btb[set][way] = entry;
        btb_merges++;
        return;
      end

      // Allocate: lowest invalid way, else the rotating victim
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

    // One tag per set, the invariant the merge rule keeps
    function int duplicate_tags();
      int count;
      count = 0;
      for (int set = 0; set < BTB_SETS; set++) begin
        for (int a = 0; a < BTB_WAYS; a++) begin
          for (int b = a + 1; b < BTB_WAYS; b++) begin
            if (btb[set][a].valid && btb[set][b].valid && btb[set][a].tag == btb[set][b].tag)
              count++;
          end
        end
      end
      return count;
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
      pred_expect_t                 result;
      pred_block_t                  blk;
      logic         [BTB_SET_W-1:0] set;
      logic         [BTB_TAG_W-1:0] tag;
      logic         [IND_IDX_W-1:0] ind_idx;
      btb_entry_t                   entry;
      int                           hit_way;
      int unsigned                  nslots;
      int                           exit_slot;
      int unsigned                  nt_count;
      pc_t                          target;
      bit                           target_known;

      nslots = block_slots(start);
      set = btb_set(start);
      tag = btb_tag(start);
      hit_way = -1;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (btb[set][w].valid && btb[set][w].tag == tag) hit_way = w;
      end
      entry = (hit_way >= 0) ? btb[set][hit_way] : '0;
      ind_idx = ind_index(start, snap.phist);

      blk = '0;
      blk.valid = 1'b1;
      blk.start = start;
      blk.nslots = SLOT_CNT_W'(nslots);
      blk.dir = predict_dir(read_dir(start, snap));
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
        if (is_uncond(blk.types[s]) || (is_cond(blk.types[s]) && blk.dir.taken[s])) exit_slot = s;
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

    // Provider and alternate use of the conditional slots of one compared block
    function void count_providers(pred_block_t blk);
      for (int s = 0; s < SLOTS; s++) begin
        if (!is_cond(blk.types[s])) continue;
        if (blk.dir.provider[s] != '0 && int'(blk.dir.provider[s]) <= TAGE_TABLES)
          tage_provided[blk.dir.provider[s]-1]++;
        if (blk.dir.provider[s] != '0 && blk.dir.taken[s] != (blk.dir.prov_ctr[s] >= 3'd4))
          tage_alt_used++;
      end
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
