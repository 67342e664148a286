// Types shared by the aligner stages
package lk_align_pkg;
  import lk_pkg::*;

  // Candidate 0 is the instruction stitched from the previous block, candidate i+1 starts at slot i
  localparam int CANDS = SLOTS + 1;
  localparam int CAND_W = 5;
  localparam int COUNT_W = 5;
  localparam int ADDRS = SLOTS + 2;
  localparam int LINE_LOW_W = 8;

  // One possible instruction of a block, whatever the boundary parse
  typedef struct packed {
    logic       len32;
    slot_type_e kind;
    pc_t        target;
    exc_t       exc;
    logic       fence_i;
  } cand_t;

  // One boundary parse of a block
  typedef struct packed {
    logic [SLOTS-1:0]              ends;
    slot_type_e [SLOTS-1:0]        types;
    logic [SLOTS-1:0][CAND_W-1:0]  end_cand;
    logic [SLOTS-1:0][CAND_W-1:0]  holds;
    logic [SLOTS-1:0][COUNT_W-1:0] count_le;
    logic [SLOTS-1:0][CAND_W-1:0]  lane_cand;
    logic                          straddle;
    logic                          fault;
    logic [CAND_W-1:0]             fault_cand;
    logic                          fence_i;
    logic [CAND_W-1:0]             fence_i_cand;
  } parse_t;

  // Room needed up to the predicted exit, for each parse
  typedef logic [1:0][COUNT_W-1:0] need_t;

  // A1 result of one block, registered into A2
  typedef struct packed {
    ftq_idx_t               ftq;
    pc_t                    start;
    slot_t                  last;
    logic                   contig;
    logic [SLOTS-1:0][15:0] half;
    logic [15:0]            first_half;
    cand_t [CANDS-1:0]      cand;
    parse_t [1:0]           parse;
    ftq_pred_t              pred;
    need_t                  need;
  } a1_block_t;

  // Room a block needs up to its predicted exit, or through its last slot when it falls
  // through. A 32-bit instruction that starts at the exit slot is counted too, because a fault
  // on it keeps it whole although it ends past the exit.
  function automatic logic [COUNT_W-1:0] room_need(logic [SLOTS-1:0][COUNT_W-1:0] count_le,
                                                   logic [SLOTS-1:0] ends, slot_t last,
                                                   logic exit_valid, slot_t exit_slot);
    slot_t bound;
    bound = exit_valid ? exit_slot : slot_t'(SLOTS - 1);
    return count_le[bound] + COUNT_W'((bound < last) && !ends[bound]);
  endfunction

  function automatic logic [4:0] fault_cause(fault_e fault);
    return (fault == FAULT_PAGE) ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS;
  endfunction

endpackage
