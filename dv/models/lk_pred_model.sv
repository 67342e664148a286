// Reference model of the predictor tables, the select tables and the L0
package lk_pred_model;
  import lk_pkg::*;

  localparam int BASE_ENTRIES = BASE_ROWS * BASE_PER_ROW;
  localparam int FOLD_TAG2_W = TAGE_TAG_W - 1;

  // Indirect lookup path: the path history and the bit it would shift out
  localparam int IND_PATH_W = IPATH_W + 1;

  // Confidence count at which a select entry names a second block, for a pair predicted from a
  // block and for a restart pair, and the count's maximum
  localparam int MODEL_SEL_LEVEL = 7;
  localparam int MODEL_RESTART_LEVEL = 7;
  localparam int MODEL_CONF_MAX = 7;

  typedef logic [TAGE_IDX_W-1:0] link_t;

  // Select entry tag, kept by the model beside each entry
  localparam int MODEL_SEL_TAG_W = 5;
  typedef logic [MODEL_SEL_TAG_W-1:0] model_tag_t;

  // Folded history in the select row: T3's, the 64 newest global history bits
  localparam int MODEL_SEL_FOLD = 2;

  // Expected prediction of one lookup, with which of its targets the model knows. Allocation
  // zeroes both targets of an entry, so a target is unknown only if an entry turns valid
  // without one.
  typedef struct {
    pred_block_t blk;
    bit          next_known;
    bit          second_known;
    bit          cut_next_known;
    bit          repl_next_known;
  } pred_expect_t;

  // Exit, next start and history update of one block for given slot directions
  typedef struct {
    int        exit_slot;
    pc_t       next;
    bit        next_known;
    hist_upd_t upd;
  } outcome_t;

  typedef struct packed {
    logic                             valid;
    logic [BTB_TAG_W-1:0]             tag;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    pc_t                              long_target;
    slot_t                            long_slot;
    logic                             long_known;
    pc_t                              second_target;
    logic                             second_known;
  } btb_entry_t;

  typedef struct packed {
    logic     valid;
    pc_t      key;
    l0_pair_t pair;
  } l0_entry_t;

  // Last writer of a select entry: a pair in P2 (predicted from X, or a restart pair at its
  // first block R) or the update queue, with the lookup history of X or R
  typedef struct packed {
    logic       valid;
    logic       from_p2;
    logic       restart;
    pc_t        pred_start;
    pc_t        first_start;
    hist_snap_t snap;
    logic       firm;
  } sel_writer_t;

  // Why a second block was misselected, from the entry's last writer and the first block's
  // full prediction now
  typedef enum int {
    MS_EXIT_CHANGED,
    MS_TURNED_WEAK,
    MS_OTHER_UPDATE,
    MS_LONG_TARGET,
    MS_ALIAS,
    MS_FIRST_CHANGED,
    MS_UNNAMED
  } misselect_cause_e;

  localparam int MS_CAUSES = 7;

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

  // History bits one update adds
  function automatic logic [4:0] upd_len(hist_upd_t upd);
    return 5'(upd.nt_count + upd.taken);
  endfunction

  // Link of a lookup: the length of the older of the two updates its snapshot lacks and the
  // newer update
  function automatic link_t dir_link(logic [4:0] older_len, hist_upd_t newer);
    return {older_len, 5'(newer.nt_count)} ^ {newer.taken, 9'b0};
  endfunction

  // T1 leaves the link out
  function automatic logic [TAGE_IDX_W-1:0] tage_index(pc_t start, hist_snap_t snap, link_t link,
                                                        int t);
    return start[10:1] ^ start[20:11] ^ snap.fold_idx[t] ^ ((t > 0) ? link : '0);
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

  // Eight-bit hash of a taken target, as the indirect path history takes it
  function automatic logic [IND_HASH_W-1:0] target_hash(pc_t target);
    return target[8:1] ^ target[16:9];
  endfunction

  function automatic logic [IPATH_W-1:0] ipath_after(logic [IPATH_W-1:0] ipath, pc_t target);
    return {ipath[IPATH_W-2:0], 1'b0} ^ IPATH_W'(target_hash(target));
  endfunction

  // Lookup path: the snapshot's ipath with the hash of the block before joined in
  function automatic logic [IND_PATH_W-1:0] ind_path(logic [IPATH_W-1:0] ipath,
                                                      logic [IND_HASH_W-1:0] ipl);
    return {ipath, 1'b0} ^ IND_PATH_W'(ipl);
  endfunction

  function automatic logic [IND_SET_W-1:0] ind_set(pc_t start, logic [IND_PATH_W-1:0] path);
    return start[8:1] ^ start[16:9] ^ path[7:0] ^ path[15:8] ^ {3'b0, path[20:16]};
  endfunction

  function automatic logic [IND_TAG_W-1:0] ind_tag(pc_t start, logic [IND_PATH_W-1:0] path);
    return start[26:17] ^ path[9:0] ^ path[19:10] ^ {9'b0, path[20]};
  endfunction

  // Way of a set that holds a tag, way 0 first, or -1
  function automatic int ind_way_of(ind_entry_t ways[IND_WAYS], logic [IND_TAG_W-1:0] tag);
    for (int way = 0; way < IND_WAYS; way++) begin
      if (ways[way].valid && ways[way].tag == tag) return way;
    end
    return -1;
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

  // Select key: the row mixes T3's history fold, the low path history bits and the lookup's link,
  // whose top bit goes onto row bit 4
  function automatic sel_key_t block_sel_key(pc_t start, hist_snap_t snap, link_t link);
    sel_key_t key;
    key.table_id = start[4:2];
    key.row = start[13:5] ^ start[22:14] ^ snap.fold_idx[MODEL_SEL_FOLD][SEL_IDX_W-1:0] ^
        snap.phist[SEL_IDX_W-1:0] ^ link[SEL_IDX_W-1:0];
    key.row[4] = key.row[4] ^ link[TAGE_IDX_W-1];
    return key;
  endfunction

  // Exit term of a select tag: the not-taken count on the low four bits, its fifth bit folded
  // with the exit direction on the top bit
  function automatic model_tag_t sel_exit_term(hist_upd_t upd);
    return {upd.taken ^ upd.nt_count[4], upd.nt_count[3:0]};
  endfunction

  // Own tag of a block start and the history update of its own exit, the same in every history
  // context, and never 0: a hash of 0 takes 31
  function automatic model_tag_t block_sel_tag(pc_t start, hist_upd_t upd);
    model_tag_t hash;
    hash = start[9:5] ^ start[14:10] ^ start[19:15] ^ sel_exit_term(upd);
    return (hash == '0) ? '1 : hash;
  endfunction

  // Shared tag of an exit, the same for every block: the exit term alone
  function automatic model_tag_t shared_sel_tag(hist_upd_t upd);
    return sel_exit_term(upd);
  endfunction

  // An entry serves a block that leaves by the exit with this update when its tag is the block's
  // own tag for that exit or the exit's shared tag. Nothing else tells the two kinds apart.
  function automatic bit sel_tag_serves(model_tag_t tag, pc_t start, hist_upd_t upd);
    return tag == block_sel_tag(start, upd) || tag == shared_sel_tag(upd);
  endfunction

  // An entry read for block X gives a second block only when it serves X's full prediction's exit
  // (the zero update for the restart read)
  function automatic sel_entry_t sel_for_block(sel_entry_t entry, model_tag_t tag, pc_t start,
                                               hist_upd_t upd);
    sel_entry_t seen;
    seen = entry;
    if (!sel_tag_serves(tag, start, upd)) seen.valid = 1'b0;
    return seen;
  endfunction

  // Stack top after one block's action. Two pops in a row still leave top[0] known.
  function automatic ras_top_t ras_after(ras_top_t top, ras_op_e op, pc_t ret_addr);
    ras_top_t result;
    result = top;
    case (op)
      RAS_PUSH: begin
        result.top[0] = ret_addr;
        result.top[1] = top.top[0];
        result.top[2] = top.top[1];
      end
      RAS_POP: begin
        result.top[0] = top.top[1];
        result.top[1] = top.top[2];
        result.top[2] = '0;
      end
      RAS_POP_PUSH: result.top[0] = ret_addr;
      default: ;
    endcase
    return result;
  endfunction

  function automatic pc_t return_address(pred_block_t blk);
    return blk.start + pc_t'(2 * int'(blk.exit_slot) + 2);
  endfunction

  // Select code of a full prediction, as written into a select entry
  function automatic sel_entry_t sel_code_of(pc_t start, logic exit_valid, slot_t exit_slot,
                                             slot_type_e exit_type, pc_t next, hist_upd_t upd);
    sel_entry_t entry;
    pc_t        half;
    entry       = '0;
    entry.valid = 1'b1;
    entry.upd   = upd;
    if (!exit_valid) begin
      entry.code = SEL_FALL;
      return entry;
    end
    // An indirect exit has no single block after its target: no second block
    if (exit_type inside {SLOT_ICALL, SLOT_IJUMP}) return '0;
    half = start + pc_t'(2 * int'(exit_slot));
    case (exit_type)
      SLOT_COND_PREV: entry.code = SEL_PREV;
      SLOT_COND_SAME: entry.code = SEL_SAME;
      SLOT_COND_NEXT: entry.code = SEL_NEXT;
      SLOT_COND_NEXT2: entry.code = SEL_NEXT2;
      SLOT_RET, SLOT_CORET: entry.code = SEL_RAS;
      default: entry.code = SEL_LONG;
    endcase
    if (entry.code inside {SEL_PREV, SEL_SAME, SEL_NEXT, SEL_NEXT2}) begin
      entry.line   = half[PC_W-1:LINE_OFF_W] != start[PC_W-1:LINE_OFF_W];
      entry.offset = next[LINE_OFF_W-1:1];
    end
    return entry;
  endfunction

  // L0 key of a block in a pair predicted from the block at pred_start, compared on bits 39:1
  function automatic pc_t l0_key(pc_t start, pc_t pred_start);
    return {start[PC_W-1:28] ^ pred_start[12:1], start[27:0]};
  endfunction

  // A full prediction is firm when no conditional slot up to its exit has a weak counter: a
  // tagged provider at 3 or 4, or the base counter at 1 or 2
  function automatic bit block_firm(pred_block_t blk);
    int last;
    last = blk.exit_valid ? int'(blk.exit_slot) : SLOTS - 1;
    for (int s = 0; s <= last; s++) begin
      if (!is_cond(blk.types[s])) continue;
      if (blk.dir.provider[s] != '0 && blk.dir.prov_ctr[s] inside {3'd3, 3'd4}) return 1'b0;
      if (blk.dir.provider[s] == '0 && blk.dir.prov_ctr[s] inside {3'd1, 3'd2}) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit exits_indirect(pred_block_t blk);
    return blk.exit_valid && blk.types[blk.exit_slot] inside {SLOT_ICALL, SLOT_IJUMP};
  endfunction

  function automatic sel_entry_t block_sel_code(pred_block_t blk);
    return sel_code_of(
        blk.start,
        blk.exit_valid,
        blk.exit_slot,
        blk.exit_valid ? blk.types[blk.exit_slot] : SLOT_NONE,
        blk.next,
        blk.upd
    );
  endfunction

  function automatic bit is_near_code(sel_code_e code);
    return code inside {SEL_PREV, SEL_SAME, SEL_NEXT, SEL_NEXT2};
  endfunction

  // Code, line, offset and update of two entries, whatever their valid bits. Line and offset
  // are zero in every code but the near ones.
  function automatic bit sel_code_same(sel_entry_t seen, sel_entry_t want);
    return seen.code == want.code && seen.upd == want.upd && seen.line == want.line &&
        seen.offset == want.offset;
  endfunction

  // A stored entry keeps its code and count while invalid, so both count either way
  function automatic bit sel_stored_same(sel_entry_t seen, sel_entry_t want);
    return seen.valid == want.valid && seen.conf == want.conf && sel_code_same(seen, want);
  endfunction

  // A code as P2 forms it (a block's code or its replacement selector) has no count
  function automatic bit sel_code_valid_same(sel_entry_t seen, sel_entry_t want);
    return seen.valid == want.valid && sel_code_same(seen, want);
  endfunction

  // Entry a P2 select write makes for the pair from X, with the own tag T and shared tag V of X's
  // claimed update (of R and the zero update for a restart pair, V then 0). A fill that finds
  // the same code with B1 firm confirms the entry and counts up: it keeps T over an entry of
  // tag T and writes V over any other. A write that does not confirm decays an entry whose tag
  // is neither T nor V while its count is above 0 (count one lower, valid bit clear, code and
  // tag kept), and otherwise writes the new code with count 0 and tag T, so a misselect always
  // writes count 0 and tag T. The entry names a second block only at the level. The
  // no-second-block code is written as zero.
  function automatic bit sel_confirms(sel_entry_t code, sel_entry_t read, bit firm, bit fill);
    return fill && code.valid && sel_code_same(read, code) && firm;
  endfunction

  function automatic bit sel_foreign(model_tag_t read_tag, model_tag_t tag, model_tag_t shared);
    return read_tag != tag && read_tag != shared;
  endfunction

  function automatic bit sel_decays(sel_entry_t code, sel_entry_t read, model_tag_t read_tag,
                                    model_tag_t tag, model_tag_t shared, bit firm, bit fill);
    return !sel_confirms(code, read, firm, fill) && sel_foreign(read_tag, tag, shared) &&
        read.conf != '0;
  endfunction

  function automatic sel_entry_t sel_written(sel_entry_t code, sel_entry_t read,
                                             model_tag_t read_tag, model_tag_t tag,
                                             model_tag_t shared, bit firm, bit fill, int level);
    sel_entry_t entry;
    int         count;
    if (sel_decays(code, read, read_tag, tag, shared, firm, fill)) begin
      entry = read;
      entry.conf = read.conf - 1'b1;
      entry.valid = 1'b0;
      return entry;
    end
    if (!code.valid) return '0;
    count = 0;
    if (sel_confirms(code, read, firm, fill))
      count = (int'(read.conf) >= MODEL_CONF_MAX) ? MODEL_CONF_MAX : int'(read.conf) + 1;
    entry       = code;
    entry.conf  = count[$bits(entry.conf)-1:0];
    entry.valid = count >= level;
    return entry;
  endfunction

  // Tag that a P2 select write leaves: the read entry's own on a decay, 0 with the
  // no-second-block code, V when the count climbs over any tag but T, else T
  function automatic model_tag_t sel_written_tag(sel_entry_t code, sel_entry_t read,
                                                 model_tag_t read_tag, model_tag_t tag,
                                                 model_tag_t shared, bit firm, bit fill);
    if (sel_decays(code, read, read_tag, tag, shared, firm, fill)) return read_tag;
    if (!code.valid) return '0;
    if (sel_confirms(code, read, firm, fill) && read_tag != tag) return shared;
    return tag;
  endfunction

  // Whether a lookup history differs from the writer's in the 160 newest global history bits
  // (the fold of T4) or in the path history, which a longer select key could take
  function automatic bit other_history(sel_writer_t writer, hist_snap_t snap);
    return writer.snap.fold_idx[3] != snap.fold_idx[3] || writer.snap.phist != snap.phist;
  endfunction

  // Cause of a misselect of the pair (B1, B2) predicted from X (pred_start, none for a restart
  // pair), where the entry that chose B2 was last written by the given writer. The entry held
  // the code of its writer's first block, so a writer with another X or another first block
  // explains the miss, and otherwise B1's code now is compared with the entry.
  function automatic misselect_cause_e misselect_cause(sel_entry_t chose, sel_writer_t writer,
                                                       bit restart, pc_t pred_start,
                                                       pred_block_t first);
    sel_entry_t now;
    if (!writer.valid || !writer.from_p2) return MS_UNNAMED;
    if (restart) begin
      if (!writer.restart || writer.first_start != first.start) return MS_ALIAS;
    end else begin
      if (writer.restart || writer.pred_start != pred_start) return MS_ALIAS;
      if (writer.first_start != first.start) return MS_FIRST_CHANGED;
    end
    now = block_sel_code(first);
    // An indirect exit writes no code at all, the valid bit included
    if (!now.valid || now.code != chose.code || now.line != chose.line ||
        now.offset != chose.offset)
      return block_firm(first) ? MS_EXIT_CHANGED : MS_TURNED_WEAK;
    if (now.upd != chose.upd) return MS_OTHER_UPDATE;
    if (chose.code == SEL_LONG) return MS_LONG_TARGET;
    return MS_UNNAMED;
  endfunction

  // Block selected after C1 by a select entry of X. Returns whether there is one.
  function automatic bit select_second(sel_entry_t entry, pc_t c1, logic dual_enable, logic x_hit,
                                       pc_t x_second, bit x_second_known, ras_top_t top,
                                       output pc_t c2, output bit known);
    line_t line;
    c2    = '0;
    known = 1'b1;
    if (!entry.valid || !dual_enable) return 1'b0;
    line = c1[PC_W-1:LINE_OFF_W] + line_t'(entry.line);
    case (entry.code)
      SEL_FALL:  c2 = c1 + pc_t'(2 * block_slots(c1));
      SEL_PREV:  c2 = {line - line_t'(1), entry.offset, 1'b0};
      SEL_SAME:  c2 = {line, entry.offset, 1'b0};
      SEL_NEXT:  c2 = {line + line_t'(1), entry.offset, 1'b0};
      SEL_NEXT2: c2 = {line + line_t'(2), entry.offset, 1'b0};
      SEL_LONG: begin
        if (!x_hit) return 1'b0;
        c2    = x_second;
        known = x_second_known;
      end
      SEL_RAS:   c2 = top.top[0];
      default:   return 1'b0;
    endcase
    return 1'b1;
  endfunction

  class pred_tables;
    logic        [    SLOTS-1:0][1:0] base           [BASE_ENTRIES];
    tage_entry_t                      tage           [ TAGE_TABLES] [TAGE_ROWS];
    btb_entry_t                       btb            [    BTB_SETS] [ BTB_WAYS];
    ind_entry_t                       ind            [    IND_SETS] [ IND_WAYS];
    logic                             ind_victim     [    IND_SETS];
    logic        [BTB_WAY_W-1:0]      alloc_count;
    sel_entry_t                       sel            [  SEL_TABLES] [ SEL_ROWS];
    sel_writer_t                      sel_writer     [  SEL_TABLES] [ SEL_ROWS];
    model_tag_t                       sel_tag        [  SEL_TABLES] [ SEL_ROWS];
    l0_entry_t                        l0             [  L0_ENTRIES];
    logic        [L0_ENTRIES-1:0]     l0_used;
    logic        [L0_ENTRIES-1:0]     l0_confirm;
    longint                           l0_made_cycle;
    int                               l0_made_index;

    // Counts of applied operations
    int unsigned                      dir_updates;
    int unsigned                      btb_merges;
    int unsigned                      btb_tag_merges;
    int unsigned                      btb_allocs;
    int unsigned                      btb_victims;
    int unsigned                      ind_updates;
    int unsigned                      second_writes;
    int unsigned                      second_dropped;
    int unsigned                      sel_writes;
    int unsigned                      l0_writes;
    int unsigned                      l0_dropped;
    int unsigned                      l0_confirms;
    int unsigned                      l0_used_clears;
    int unsigned                      l0_stale_claims;

    // Corners of the select compare and the indirect fallback write
    int unsigned                      zero_sel_fills;
    int unsigned                      ind_over_cond;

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
      second_writes = 0;
      second_dropped = 0;
      sel_writes = 0;
      l0_writes = 0;
      l0_dropped = 0;
      l0_confirms = 0;
      l0_used_clears = 0;
      l0_stale_claims = 0;
      zero_sel_fills = 0;
      ind_over_cond = 0;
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
      for (int set = 0; set < IND_SETS; set++) begin
        for (int way = 0; way < IND_WAYS; way++) ind[set][way] = '0;
        ind_victim[set] = 1'b0;
      end
      alloc_count = '0;
      for (int t = 0; t < SEL_TABLES; t++) begin
        for (int i = 0; i < SEL_ROWS; i++) begin
          sel[t][i] = '0;
          sel_writer[t][i] = '0;
          sel_tag[t][i] = '0;
        end
      end
      for (int i = 0; i < L0_ENTRIES; i++) l0[i] = '0;
      l0_used = '0;
      l0_confirm = '0;
      l0_made_cycle = -2;
      l0_made_index = -1;
    endfunction

    // Select tables
    function sel_entry_t read_sel(sel_key_t key);
      return sel[key.table_id][key.row];
    endfunction

    function sel_writer_t read_sel_writer(sel_key_t key);
      return sel_writer[key.table_id][key.row];
    endfunction

    function model_tag_t read_sel_tag(sel_key_t key);
      return sel_tag[key.table_id][key.row];
    endfunction

    // A fill that reads an entry left all zero, after reset or an indirect exit, takes it for a
    // fall-through code with update zero, so such a code counts one from its first fill. Tag 0
    // is shared, so this holds for every block.
    function void note_fill(sel_entry_t code, sel_entry_t read, model_tag_t read_tag, bit firm);
      if (firm && code.valid && sel_stored_same(read, '0) && read_tag == '0 &&
          sel_code_same(read, code))
        zero_sel_fills++;
    endfunction

    function void apply_sel(sel_write_t wr, sel_writer_t writer = '0, model_tag_t tag = '0);
      if (!wr.valid) return;
      sel[wr.key.table_id][wr.key.row] = wr.entry;
      sel_writer[wr.key.table_id][wr.key.row] = writer;
      sel_tag[wr.key.table_id][wr.key.row] = tag;
      sel_writes++;
    endfunction

    // L0
    function int find_l0(pc_t key);
      foreach (l0[i]) begin
        if (l0[i].valid && l0[i].key[PC_W-1:1] == key[PC_W-1:1]) return i;
      end
      return -1;
    endfunction

    function l0_result_t read_l0(pc_t key);
      l0_result_t result;
      int         index;
      result = '0;
      index  = find_l0(key);
      if (index >= 0) begin
        result.hit  = 1'b1;
        result.pair = l0[index].pair;
      end
      return result;
    endfunction

    // Entry a new key replaces: the lowest invalid one, else the lowest one not used, else 0
    function int l0_victim();
      foreach (l0[i]) if (!l0[i].valid) return i;
      foreach (l0[i]) if (!l0_used[i]) return i;
      return 0;
    endfunction

    // One cycle of L0 changes from P2: the claim checked there (the entry its lookup hit in the
    // previous cycle, -1 for none) and the write tried. A write to an entry in the lookup cycle
    // means that entry did not give the claim. Bits set and cleared in one cycle end clear.
    function void apply_l0(longint cycle, l0_write_t wr, int claim_index, bit claim_right,
                           bit claim_used);
      logic [L0_ENTRIES-1:0] set_confirm;
      logic [L0_ENTRIES-1:0] clear_confirm;
      logic [L0_ENTRIES-1:0] set_used;
      int                    slot;
      set_confirm   = '0;
      clear_confirm = '0;
      set_used      = '0;

      if (claim_index >= 0 && l0_made_cycle == cycle - 1 && l0_made_index == claim_index) begin
        l0_stale_claims++;
        claim_index = -1;
      end
      if (claim_index >= 0) begin
        set_confirm[claim_index] = claim_right;
        set_used[claim_index]    = claim_used;
      end

      if (wr.valid) begin
        slot = find_l0(wr.key);
        if (slot >= 0 && l0_confirm[slot]) begin
          clear_confirm[slot] = 1'b1;
          l0_dropped++;
        end else begin
          if (slot < 0) slot = l0_victim();
          l0[slot].valid      = 1'b1;
          l0[slot].key        = wr.key;
          l0[slot].pair       = wr.pair;
          clear_confirm[slot] = 1'b1;
          set_used[slot]      = 1'b1;
          l0_made_cycle       = cycle;
          l0_made_index       = slot;
          l0_writes++;
        end
      end

      l0_confirms += $countones(set_confirm & ~clear_confirm);
      l0_confirm = (l0_confirm | set_confirm) & ~clear_confirm;
      if (&l0_used) begin
        l0_used = set_used;
        l0_used_clears++;
      end else begin
        l0_used |= set_used;
      end
    endfunction

    // Direction tables
    function dir_rows_t read_dir(pc_t start, hist_snap_t snap, link_t link);
      dir_rows_t rows;
      rows.base = base[base_index(start)];
      for (int t = 0; t < TAGE_TABLES; t++) begin
        rows.idx[t]     = tage_index(start, snap, link, t);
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
    function void apply_dir(dir_update_t upd, link_t link);
      dir_rows_t rows;
      int        prov       [SLOTS];
      int        alloc_slot;
      if (!upd.valid) return;
      rows = read_dir(upd.start, upd.snap, link);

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
      slot_t                      old_slot;
      pc_t                        old_target;
      slot_type_e                 old_type;
      bit                         types_kept;
      if (!upd.valid) return;
      set = btb_set(upd.start);
      tag = btb_tag(upd.start);
      if (upd.second_valid) second_writes++;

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
        old_slot = entry.long_slot;
        old_target = entry.long_target;
        old_type = entry.types[old_slot];
        types_kept = 1'b1;
        for (int s = 0; s < SLOTS; s++) begin
          if (upd.known[s] && upd.types[s] != entry.types[s]) types_kept = 1'b0;
          if (upd.known[s]) begin
            entry.types[s]   = upd.types[s];
            entry.offsets[s] = upd.offsets[s];
          end
        end
        if (upd.long_valid) begin
          // The fallback write of an indirect exit, which changes no slot type, over a long
          // conditional's target
          if (types_kept && old_type == SLOT_COND_LONG && old_target != '0 &&
              upd.long_slot != old_slot &&
              entry.types[upd.long_slot] inside {SLOT_ICALL, SLOT_IJUMP} &&
              upd.long_target != old_target)
            ind_over_cond++;
          entry.long_target = upd.long_target;
          entry.long_slot   = upd.long_slot;
          entry.long_known  = 1'b1;
        end
        if (upd.second_valid) begin
          entry.second_target = upd.second_target;
          entry.second_known  = 1'b1;
        end
        btb[set][way] = entry;
        btb_merges++;
        return;
      end

      // A second-target write alone never allocates
      if (upd.second_valid && upd.known == '0 && !upd.long_valid) begin
        second_dropped++;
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
      // A new entry starts with zero long and second-block targets
      entry              = '0;
      entry.valid        = 1'b1;
      entry.tag          = tag;
      entry.long_known   = 1'b1;
      entry.second_known = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        entry.types[s]   = upd.known[s] ? upd.types[s] : SLOT_NONE;
        entry.offsets[s] = upd.known[s] ? upd.offsets[s] : '0;
      end
      if (upd.long_valid) begin
        entry.long_target = upd.long_target;
        entry.long_slot   = upd.long_slot;
        entry.long_known  = 1'b1;
      end
      if (upd.second_valid) begin
        entry.second_target = upd.second_target;
        entry.second_known  = 1'b1;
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

    // The way holding the tag, else the lowest invalid way, else the victim, which then names
    // the other way
    function void apply_ind(ind_update_t upd);
      logic [IND_PATH_W-1:0] path;
      logic [ IND_SET_W-1:0] set;
      logic [ IND_TAG_W-1:0] tag;
      int                    way;
      if (!upd.valid) return;
      path = ind_path(upd.ipath, upd.link);
      set  = ind_set(upd.start, path);
      tag  = ind_tag(upd.start, path);
      way  = ind_way_of(ind[set], tag);
      if (way < 0) begin
        for (int w = IND_WAYS - 1; w >= 0; w--) if (!ind[set][w].valid) way = w;
      end
      if (way < 0) way = int'(ind_victim[set]);
      ind[set][way].valid  = 1'b1;
      ind[set][way].tag    = tag;
      ind[set][way].target = upd.target;
      ind_victim[set]      = (way == 0);
      ind_updates++;
    endfunction

    // Exit, next start and update of a block whose slot types and directions are given, with
    // the direction of one slot replaced (flip_slot < 0 for none)
    function outcome_t resolve(pc_t start, int unsigned nslots, slot_type_e types[SLOTS],
                               logic [SLOTS-1:0] taken, int flip_slot, logic flip_taken,
                               btb_entry_t entry, logic ind_hit, pc_t ind_target,
                               ras_top_t ras_top);
      outcome_t result;
      int       nt_count;
      bit       known;
      result.exit_slot = -1;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        logic dir_taken;
        dir_taken = (s == flip_slot) ? flip_taken : taken[s];
        if (is_uncond(types[s]) || (is_cond(types[s]) && dir_taken)) result.exit_slot = s;
      end
      nt_count = 0;
      for (int s = 0; s < ((result.exit_slot >= 0) ? result.exit_slot : int'(nslots)); s++) begin
        if (is_cond(types[s])) nt_count++;
      end
      result.next = start + pc_t'(2 * nslots);
      result.next_known = 1'b1;
      if (result.exit_slot >= 0) begin
        result.next = exit_target(
            start,
            result.exit_slot,
            types[result.exit_slot],
            entry,
            ind_hit,
            ind_target,
            ras_top,
            known
        );
        result.next_known = known;
      end
      result.upd.nt_count = SLOT_CNT_W'(nt_count);
      result.upd.taken = (result.exit_slot >= 0);
      return result;
    endfunction

    // Full prediction of one block
    function pred_expect_t lookup(pc_t start, hist_snap_t snap, link_t link,
                                  logic [IND_HASH_W-1:0] ipl, logic [1:0] clear_slots,
                                  logic pred_enable, ras_top_t ras_top);
      pred_expect_t                 result;
      pred_block_t                  blk;
      logic         [BTB_SET_W-1:0] set;
      logic         [BTB_TAG_W-1:0] tag;
      logic         [IND_SET_W-1:0] ind_idx;
      logic        [IND_PATH_W-1:0] path;
      int                           ind_hit_way;
      pc_t                          ind_target;
      btb_entry_t                   entry;
      int                           hit_way;
      int unsigned                  nslots;
      slot_type_e                   types     [SLOTS];
      outcome_t                     fp;
      outcome_t                     flipped;
      int                           last_cond;
      int                           below;
      bit                           known;

      nslots = block_slots(start);
      set = btb_set(start);
      tag = btb_tag(start);
      hit_way = -1;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (btb[set][w].valid && btb[set][w].tag == tag) hit_way = w;
      end
      entry = (hit_way >= 0) ? btb[set][hit_way] : '0;
      path = ind_path(snap.ipath, ipl);
      ind_idx = ind_set(start, path);
      ind_hit_way = ind_way_of(ind[ind_idx], ind_tag(start, path));
      ind_target = (ind_hit_way >= 0) ? ind[ind_idx][ind_hit_way].target : '0;

      blk = '0;
      blk.valid = 1'b1;
      blk.start = start;
      blk.nslots = SLOT_CNT_W'(nslots);
      blk.dir = predict_dir(read_dir(start, snap, link));
      blk.btb_hit = (hit_way >= 0);
      blk.btb_way = (hit_way >= 0) ? BTB_WAY_W'(hit_way) : '0;
      blk.ind_hit = ind_hit_way >= 0;
      blk.snap = snap;
      blk.second_target = entry.second_target;

      // Slot types as used
      for (int s = 0; s < SLOTS; s++) begin
        types[s] = SLOT_NONE;
        if (pred_enable && hit_way >= 0 && s < int'(nslots) && s >= int'(clear_slots))
          types[s] = entry.types[s];
        blk.types[s] = types[s];
      end

      fp = resolve(
          start,
          nslots,
          types,
          blk.dir.taken,
          -1,
          1'b0,
          entry,
          blk.ind_hit,
          ind_target,
          ras_top
      );
      if (fp.exit_slot >= 0) begin
        blk.exit_valid = 1'b1;
        blk.exit_slot = slot_t'(fp.exit_slot);
        blk.ras_op = slot_ras_op(types[fp.exit_slot]);
      end
      blk.next = fp.next;
      blk.upd = fp.upd;
      result.next_known = fp.next_known;
      result.second_known = (hit_way >= 0) && entry.second_known;

      // Alternate outcome of the last conditional at or below the exit
      last_cond = -1;
      for (int s = 0; s <= ((fp.exit_slot >= 0) ? fp.exit_slot : int'(nslots) - 1); s++) begin
        if (is_cond(types[s])) last_cond = s;
      end
      result.cut_next_known  = 1'b1;
      result.repl_next_known = 1'b1;
      if (last_cond >= 0) begin
        below = 0;
        for (int s = 0; s < last_cond; s++) if (is_cond(types[s])) below++;
        blk.alt.valid = 1'b1;
        blk.alt.slot = slot_t'(last_cond);
        blk.alt.taken = !blk.dir.taken[last_cond];
        blk.alt.cut_upd.nt_count = SLOT_CNT_W'(below + (blk.alt.taken ? 0 : 1));
        blk.alt.cut_upd.taken = blk.alt.taken;
        if (blk.alt.taken) begin
          blk.alt.cut_next = exit_target(
              start,
              last_cond,
              types[last_cond],
              entry,
              blk.ind_hit,
              ind_target,
              ras_top,
              known
          );
          result.cut_next_known = known;
        end else begin
          blk.alt.cut_next = start + pc_t'(2 * last_cond + 2);
        end
        flipped = resolve(
            start,
            nslots,
            types,
            blk.dir.taken,
            last_cond,
            blk.alt.taken,
            entry,
            blk.ind_hit,
            ind_target,
            ras_top
        );
        blk.alt.repl = sel_code_of(
            start,
            flipped.exit_slot >= 0,
            slot_t'((flipped.exit_slot >= 0) ? flipped.exit_slot : 0),
            (flipped.exit_slot >= 0) ? types[flipped.exit_slot] : SLOT_NONE,
            flipped.next,
            flipped.upd
        );
        blk.alt.repl_next = flipped.next;
        result.repl_next_known = flipped.next_known;
      end

      result.blk = blk;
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
