// Types and pointer helpers private to lk_ftq and its submodules
package lk_ftq_pkg;
  import lk_pkg::*;

  // Entry pointer with a wrap bit, and a block pointer
  typedef logic [FTQ_ENTRY_W:0] ftq_eptr_t;

  typedef struct packed {
    ftq_eptr_t entry;
    logic      pos;
  } ftq_bptr_t;

  // Prediction fields that fetch, prefetch, align and recovery read every cycle
  typedef struct packed {
    pc_t                    start;
    logic [SLOT_CNT_W-1:0]  nslots;
    logic                   exit_valid;
    slot_t                  exit_slot;
    pc_t                    next;
    ras_op_e                ras_op;
    slot_type_e [SLOTS-1:0] types;
  } ftq_blk_t;

  // Prediction fields read only at retire
  typedef struct packed {
    dir_pred_t            dir;
    logic                 btb_hit;
    logic [BTB_WAY_W-1:0] btb_way;
    logic                 ind_hit;
    pc_t                  second_target;
    hist_snap_t           snap;
    alt_t                 alt;
  } ftq_late_t;

  // Actual slot contents from align, read at retire
  typedef struct packed {
    logic [SLOTS-1:0]                 known;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    logic                             long_valid;
    pc_t                              long_target;
    slot_t                            long_slot;
  } ftq_actual_t;

  // Actual slot types for redirect recovery
  typedef struct packed {
    logic [SLOTS-1:0]       known;
    slot_type_e [SLOTS-1:0] types;
  } ftq_rec_t;

  // Entry a lies before entry b, at most a full queue behind it
  function automatic logic entry_before(ftq_eptr_t a, ftq_eptr_t b);
    ftq_eptr_t diff;
    diff = b - a;
    return (diff != '0) && (int'(diff) <= FTQ_ENTRIES);
  endfunction

  function automatic logic block_before(ftq_bptr_t a, ftq_bptr_t b);
    logic [FTQ_ENTRY_W+1:0] diff;
    diff = {b.entry, b.pos} - {a.entry, a.pos};
    return (diff != '0) && (int'(diff) <= FTQ_BLOCKS);
  endfunction

  // Pointer of an entry index, counted from the oldest kept entry
  function automatic ftq_eptr_t to_ptr(ftq_eptr_t head, logic [FTQ_ENTRY_W-1:0] entry);
    logic [FTQ_ENTRY_W-1:0] offset;
    offset = entry - head[FTQ_ENTRY_W-1:0];
    return head + ftq_eptr_t'(offset);
  endfunction

  // The block after blk, which is position 1 of the same entry when that one holds two
  function automatic ftq_bptr_t next_block(ftq_bptr_t blk, logic has_second);
    ftq_bptr_t next;
    if (!blk.pos && has_second) begin
      next.entry = blk.entry;
      next.pos   = 1'b1;
    end else begin
      next.entry = blk.entry + ftq_eptr_t'(1);
      next.pos   = 1'b0;
    end
    return next;
  endfunction

endpackage
