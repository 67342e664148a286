// Types and history functions private to lk_hist and its submodules
package lk_hist_pkg;
  import lk_pkg::*;

  localparam int MAX_UPD_BITS = SLOTS;
  localparam int UPD_LEN_W = SLOT_CNT_W + 1;
  localparam int IDX_FOLD_W = TAGE_IDX_W;
  localparam int TAG_FOLD_W = TAGE_TAG_W;
  localparam int TAG2_FOLD_W = TAGE_TAG_W - 1;
  localparam int MAX_HIST_LEN = TAGE_HIST_LEN[TAGE_TABLES-1];

  // A recovery to the oldest nameable block reads history bits up to MAX_HIST_LEN
  // behind its pointer, so the speculative bits written since must not wrap onto
  // them. Three pairs (P0, P1, P2) can add two blocks each after the check.
  localparam int HIST_WINDOW = GHIST_BUF - MAX_HIST_LEN - 6 * MAX_UPD_BITS;

  // Newest history bits kept with every state, enough for the two short tables
  localparam int RECENT_W = TAGE_HIST_LEN[1];

  // A history state: the snapshot the tables see and the newest bits behind it
  typedef struct packed {
    hist_snap_t          snap;
    logic [RECENT_W-1:0] recent;
  } hist_state_t;

  // Recovery entry of one block: the state before it and the state after the
  // cut at its last conditional with the alternate direction
  typedef struct packed {
    hist_state_t prior;
    hist_state_t cut;
    slot_t       alt_slot;
    logic        alt_taken;
  } rec_entry_t;

  // Redirect registered for recovery in the cycle after it arrives
  typedef struct packed {
    logic       valid;
    rd_src_e    src;
    rd_kind_e   kind;
    ftq_idx_t   ftq;
    slot_t      slot;
    logic       taken;
    logic       after;
    logic       refetch;
    ras_op_e      ras_op;
    hist_target_t target_bits;
  } hist_redirect_t;

  // One pending table update, built when a retired block enters the queue
  typedef struct packed {
    logic                             dir;
    logic                             btb;
    logic                             ind;
    pc_t                              start;
    logic [SLOTS-1:0]                 cond;
    logic [SLOTS-1:0]                 taken;
    logic [SLOTS-1:0]                 pred_taken;
    hist_snap_t                       snap;
    logic                             btb_hit;
    logic [BTB_WAY_W-1:0]             btb_way;
    logic [SLOTS-1:0]                 known;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    logic                             long_valid;
    pc_t                              long_target;
    slot_t                            long_slot;
    pc_t                              ind_target;
  } upd_entry_t;

  function automatic logic [UPD_LEN_W-1:0] upd_len(hist_upd_t upd);
    return UPD_LEN_W'(upd.nt_count) + UPD_LEN_W'(upd.taken);
  endfunction

  function automatic logic [SLOT_CNT_W-1:0] count_ones(logic [SLOTS-1:0] mask);
    logic [SLOT_CNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < SLOTS; i++) total = total + SLOT_CNT_W'(mask[i]);
    return total;
  endfunction

  // Rotate the low WIDTH bits of a fold left by amount (0 to 31, taken modulo WIDTH)
  function automatic logic [IDX_FOLD_W-1:0] fold_rotate(logic [IDX_FOLD_W-1:0] fold, int width,
                                                        logic [4:0] amount);
    logic [IDX_FOLD_W-1:0] value;
    logic [IDX_FOLD_W-1:0] rotated;
    int step;
    value = fold;
    for (int b = 0; b < 5; b++) begin
      step = (1 << b) % width;
      rotated = '0;
      for (int i = 0; i < width; i++) rotated[(i+step)%width] = value[i];
      if (amount[b]) value = rotated;
    end
    return value;
  endfunction

  // The MAX_UPD_BITS buffer bits that can leave a window of LENGTH bits ending at
  // ptr, oldest first. The rotation takes its large steps first, so each stage
  // keeps only the bits that the later, smaller steps can still reach.
  function automatic logic [MAX_UPD_BITS-1:0] hist_window(logic [GHIST_BUF-1:0] history,
                                                          logic [GHIST_PTR_W-1:0] ptr, int length);
    logic [2*GHIST_BUF-1:0] value;
    value = {history, history};
    for (int b = GHIST_PTR_W - 1; b >= 0; b--) begin
      if (ptr[b]) value = value >> (1 << b);
    end
    return value[GHIST_BUF-length+1+:MAX_UPD_BITS];
  endfunction

  // Indirect path history after one taken target
  function automatic logic [IPATH_W-1:0] ipath_step(logic [IPATH_W-2:0] kept,
                                                    logic [IND_HASH_W-1:0] hash);
    return {kept, 1'b0} ^ IPATH_W'(hash);
  endfunction

  // State after one block's update. The short tables take their leaving bits
  // from the state's newest bits, the long ones from the buffer. The buffer may
  // still lack the newest two blocks of the state, which the long tables never
  // reach (their leaving bits lie at least 48 behind the pointer).
  function automatic hist_state_t hist_step(hist_state_t state, hist_upd_t upd,
                                            hist_target_t target_bits,
                                            logic [GHIST_BUF-1:0] history);
    hist_state_t next;
    logic [UPD_LEN_W-1:0] length;
    logic [MAX_UPD_BITS-1:0] window;
    logic [IDX_FOLD_W-1:0] leave_idx;
    logic [IDX_FOLD_W-1:0] leave_tag;
    logic [IDX_FOLD_W-1:0] leave_tag2;
    logic [IDX_FOLD_W-1:0] fold;
    logic old_bit;
    int distance;
    next   = state;
    length = upd_len(upd);
    for (int t = 0; t < TAGE_TABLES; t++) begin
      leave_idx  = '0;
      leave_tag  = '0;
      leave_tag2 = '0;
      window     = '0;
      if (TAGE_HIST_LEN[t] > RECENT_W) begin
        window = hist_window(history, state.snap.ptr, TAGE_HIST_LEN[t]);
      end
      for (int m = 0; m < MAX_UPD_BITS; m++) begin
        if (m < TAGE_HIST_LEN[t]) begin
          distance = TAGE_HIST_LEN[t] - 1 - m;
          if (TAGE_HIST_LEN[t] > RECENT_W) old_bit = window[m];
          else old_bit = state.recent[distance];
          old_bit = old_bit && (UPD_LEN_W'(m) < length);
          leave_idx[distance%IDX_FOLD_W] ^= old_bit;
          leave_tag[distance%TAG_FOLD_W] ^= old_bit;
          leave_tag2[distance%TAG2_FOLD_W] ^= old_bit;
        end
      end
      fold = fold_rotate(state.snap.fold_idx[t] ^ leave_idx, IDX_FOLD_W, 5'(length));
      fold[0] ^= upd.taken;
      next.snap.fold_idx[t] = fold;
      fold = fold_rotate({1'b0, state.snap.fold_tag[t]} ^ leave_tag, TAG_FOLD_W, 5'(length));
      fold[0] ^= upd.taken;
      next.snap.fold_tag[t] = fold[TAG_FOLD_W-1:0];
      fold = fold_rotate({2'b0, state.snap.fold_tag2[t]} ^ leave_tag2, TAG2_FOLD_W, 5'(length));
      fold[0] ^= upd.taken;
      next.snap.fold_tag2[t] = fold[TAG2_FOLD_W-1:0];
    end
    next.recent = (state.recent << length) | RECENT_W'(upd.taken);
    if (upd.taken) begin
      next.snap.phist = {state.snap.phist[PHIST_W-3:0], target_bits.path};
      next.snap.ipath = ipath_step(state.snap.ipath[IPATH_W-2:0], target_bits.hash);
    end
    next.snap.ptr = state.snap.ptr + GHIST_PTR_W'(length);
    return next;
  endfunction

  // The same state as hist_step, for an update that arrives late: the result of
  // every length is formed from the state alone, the length picks one, and the
  // taken bit then only flips the newest bit.
  function automatic hist_state_t hist_step_late(
      hist_state_t state, hist_upd_t upd, hist_target_t target_bits,
      logic [GHIST_BUF-1:0] history);
    hist_state_t options[MAX_UPD_BITS+1];
    hist_state_t next;
    hist_upd_t zeros;
    logic [MAX_UPD_BITS:0] picked;
    for (int n = 0; n <= MAX_UPD_BITS; n++) begin
      picked[n] = upd.taken ? (n > 0) && (upd.nt_count == SLOT_CNT_W'(n - 1)) :
          (upd.nt_count == SLOT_CNT_W'(n));
      zeros.nt_count = SLOT_CNT_W'(n);
      zeros.taken = 1'b0;
      options[n] = hist_step(state, zeros, '0, history);
    end
    next = '0;
    for (int n = 0; n <= MAX_UPD_BITS; n++) begin
      next = next | (options[n] & {$bits(hist_state_t) {picked[n]}});
    end
    if (upd.taken) begin
      for (int t = 0; t < TAGE_TABLES; t++) begin
        next.snap.fold_idx[t][0]  = !next.snap.fold_idx[t][0];
        next.snap.fold_tag[t][0]  = !next.snap.fold_tag[t][0];
        next.snap.fold_tag2[t][0] = !next.snap.fold_tag2[t][0];
      end
      next.recent[0]  = 1'b1;
      next.snap.phist = {state.snap.phist[PHIST_W-3:0], target_bits.path};
      next.snap.ipath = ipath_step(state.snap.ipath[IPATH_W-2:0], target_bits.hash);
    end
    return next;
  endfunction

  // Buffer after one block: nt_count zeros, then the taken bit as the newest
  function automatic logic [GHIST_BUF-1:0] hist_push(logic [GHIST_BUF-1:0] history,
                                                     logic [GHIST_PTR_W-1:0] ptr, hist_upd_t upd);
    logic [GHIST_BUF-1:0] next;
    next = history;
    // Compared with nt_count directly, so the update's length needs no add
    for (int k = 1; k <= MAX_UPD_BITS; k++) begin
      if (SLOT_CNT_W'(k) <= upd.nt_count) begin
        next[ptr+GHIST_PTR_W'(k)] = 1'b0;
      end else if (upd.taken && (SLOT_CNT_W'(k - 1) == upd.nt_count)) begin
        next[ptr+GHIST_PTR_W'(k)] = 1'b1;
      end
    end
    return next;
  endfunction

  function automatic logic uses_long_target(slot_type_e kind);
    return kind inside {SLOT_CALL, SLOT_JUMP, SLOT_COND_LONG, SLOT_ICALL, SLOT_IJUMP};
  endfunction

  function automatic logic uses_stored_target(slot_type_e kind);
    return kind inside {SLOT_CALL, SLOT_JUMP, SLOT_COND_PREV, SLOT_COND_SAME, SLOT_COND_NEXT,
                        SLOT_COND_NEXT2, SLOT_COND_LONG};
  endfunction

endpackage
