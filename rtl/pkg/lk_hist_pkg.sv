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
  // them. Three lookups (P0, P1, P2) can each add MAX_UPD_BITS after the check.
  localparam int HIST_WINDOW = GHIST_BUF - MAX_HIST_LEN - 3 * MAX_UPD_BITS;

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
    ras_op_e    ras_op;
    logic [1:0] target_bits;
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

  // Folds, path history and pointer after one block's update. Bits leaving each
  // table's window are read from the buffer at fixed distances from the pointer.
  function automatic hist_snap_t hist_advance(
      hist_snap_t snap, hist_upd_t upd, logic [1:0] target_bits, logic [GHIST_BUF-1:0] history);
    hist_snap_t next;
    logic [UPD_LEN_W-1:0] length;
    logic [IDX_FOLD_W-1:0] leave_idx;
    logic [IDX_FOLD_W-1:0] leave_tag;
    logic [IDX_FOLD_W-1:0] leave_tag2;
    logic [IDX_FOLD_W-1:0] fold;
    logic [GHIST_PTR_W-1:0] position;
    logic old_bit;
    int distance;
    next   = snap;
    length = upd_len(upd);
    for (int t = 0; t < TAGE_TABLES; t++) begin
      leave_idx  = '0;
      leave_tag  = '0;
      leave_tag2 = '0;
      for (int m = 0; m < MAX_UPD_BITS; m++) begin
        if (m < TAGE_HIST_LEN[t]) begin
          distance = TAGE_HIST_LEN[t] - 1 - m;
          position = snap.ptr - GHIST_PTR_W'(distance);
          old_bit  = history[position] && (UPD_LEN_W'(m) < length);
          leave_idx[distance%IDX_FOLD_W] ^= old_bit;
          leave_tag[distance%TAG_FOLD_W] ^= old_bit;
          leave_tag2[distance%TAG2_FOLD_W] ^= old_bit;
        end
      end
      fold = fold_rotate(snap.fold_idx[t] ^ leave_idx, IDX_FOLD_W, 5'(length));
      fold[0] ^= upd.taken;
      next.fold_idx[t] = fold;
      fold = fold_rotate({1'b0, snap.fold_tag[t]} ^ leave_tag, TAG_FOLD_W, 5'(length));
      fold[0] ^= upd.taken;
      next.fold_tag[t] = fold[TAG_FOLD_W-1:0];
      fold = fold_rotate({2'b0, snap.fold_tag2[t]} ^ leave_tag2, TAG2_FOLD_W, 5'(length));
      fold[0] ^= upd.taken;
      next.fold_tag2[t] = fold[TAG2_FOLD_W-1:0];
    end
    if (upd.taken) next.phist = {snap.phist[PHIST_W-3:0], target_bits};
    next.ptr = snap.ptr + GHIST_PTR_W'(length);
    return next;
  endfunction

  // Buffer after one block: nt_count zeros, then the taken bit as the newest
  function automatic logic [GHIST_BUF-1:0] hist_push(logic [GHIST_BUF-1:0] history,
                                                     logic [GHIST_PTR_W-1:0] ptr, hist_upd_t upd);
    logic [GHIST_BUF-1:0] next;
    logic [UPD_LEN_W-1:0] length;
    next   = history;
    length = upd_len(upd);
    for (int k = 1; k <= MAX_UPD_BITS; k++) begin
      if (UPD_LEN_W'(k) <= length) begin
        next[ptr+GHIST_PTR_W'(k)] = (UPD_LEN_W'(k) == length) && upd.taken;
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
