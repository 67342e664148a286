// Shared parameters and types of the langkawi-ifu fetch unit
package lk_pkg;

  // Address widths
  localparam int XLEN = 64;
  localparam int VADDR_W = 39;
  localparam int PC_W = 40;
  localparam int PADDR_W = 56;
  localparam int VPN_W = 27;
  localparam int PPN_W = 44;
  localparam int ASID_W = 16;
  localparam logic [XLEN-1:0] BOOT_PC_DEFAULT = 64'h0000_0000_8000_0000;

  // Fetch blocks
  localparam int BLOCK_BYTES = 32;
  localparam int SLOTS = 16;
  localparam int SLOT_W = 4;
  localparam int SLOT_CNT_W = 5;
  localparam int PAGE_OFF_W = 12;
  localparam int LINE_OFF_W = 6;
  localparam int LINE_W = PC_W - LINE_OFF_W;
  localparam int NEAR_OFF_W = 5;

  // Instruction cache
  localparam int IC_SETS = 256;
  localparam int IC_SET_W = 8;
  localparam int IC_WAYS = 4;
  localparam int IC_WAY_W = 2;
  localparam int IC_BANKS = 8;
  localparam int IC_BANK_W = 3;
  localparam int IC_TAG_BANKS = 4;
  localparam int IC_BANK_ROWS = 64;
  localparam int IC_HALF_BITS = 256;
  localparam int IC_TAG_W = PADDR_W - PAGE_OFF_W;
  localparam int IC_FILL_BUFS = 8;
  localparam int IC_PROBE_AHEAD = 4;

  // AXI4 refill
  localparam int AXI_ID_W = 3;
  localparam int AXI_ADDR_W = PADDR_W;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_BEATS = 4;

  // FTQ and history
  localparam int FTQ_ENTRIES = 32;
  localparam int FTQ_ENTRY_W = 5;
  localparam int FTQ_BLOCKS = 2 * FTQ_ENTRIES;
  localparam int GHIST_BUF = 512;
  localparam int GHIST_PTR_W = 9;
  localparam int PHIST_W = 32;
  localparam int UPDQ_DEPTH = 16;
  localparam int WALK_ROWS = 1024;
  localparam int WALK_ROW_W = 10;

  // Predictor tables
  localparam int L0_ENTRIES = 64;
  localparam int BTB_SETS = 1024;
  localparam int BTB_SET_W = 10;
  localparam int BTB_WAYS = 4;
  localparam int BTB_WAY_W = 2;
  localparam int BTB_TAG_W = 12;
  localparam int BASE_ROWS = 1024;
  localparam int BASE_ROW_W = 10;
  localparam int BASE_PER_ROW = 4;
  localparam int TAGE_TABLES = 4;
  localparam int TAGE_ROWS = 1024;
  localparam int TAGE_IDX_W = 10;
  localparam int TAGE_TAG_W = 9;
  localparam int TAGE_HIST_LEN[TAGE_TABLES] = '{10, 25, 64, 160};
  localparam int SEL_TABLES = 8;
  localparam int SEL_ROWS = 512;
  localparam int SEL_IDX_W = 9;
  localparam int SEL_TABLE_W = 3;
  localparam int SEL_CONF_W = 3;
  localparam int SEL_TAG_W = 5;
  // Folded history of the select row, one of the tagged tables'. T3's 64 bits cover the whole run
  // of a counted loop of up to 64/p passes of p bits, so the pass before the last one gets a key
  // of its own. T4's 160 bits split the keys of the loops kernel over too many contexts.
  localparam int SEL_HIST_FOLD = 2;
  localparam int SEL_LEVEL = 7;
  localparam int SEL_RESTART_LEVEL = 7;
  localparam int RAS_DEPTH = 32;
  localparam int RAS_PTR_W = 5;
  localparam int RAS_NODES = 64;
  localparam int RAS_NODE_W = 6;
  localparam int IND_SETS = 256;
  localparam int IND_SET_W = 8;
  localparam int IND_WAYS = 2;
  localparam int IND_TAG_W = 10;
  localparam int IND_HASH_W = 8;
  localparam int IPATH_W = 20;

  // Translation and protection
  localparam int ITLB_ENTRIES = 32;
  localparam int ITLB_PORTS = 3;
  localparam int PMP_ENTRIES = 16;
  localparam int L2TLB_ID_W = 1;

  // Align and decode
  localparam int IBUF_DEPTH = 24;
  localparam int DEC_WIDTH = 8;

  // CSR addresses seen on the CSR write port
  localparam logic [11:0] CSR_SATP = 12'h180;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] CSR_PMPADDR0 = 12'h3B0;
  localparam logic [11:0] CSR_FECTL = 12'h7C0;

  // Front-end control register fields
  localparam int FECTL_PRED_OFF = 0;
  localparam int FECTL_L0_OFF = 1;
  localparam int FECTL_DUAL_OFF = 2;
  localparam int FECTL_PREFETCH_OFF = 3;

  // Exception causes
  localparam logic [4:0] CAUSE_FETCH_ACCESS = 5'd1;
  localparam logic [4:0] CAUSE_ILLEGAL = 5'd2;
  localparam logic [4:0] CAUSE_FETCH_PAGE = 5'd12;

  typedef logic [PC_W-1:0] pc_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LINE_W-1:0] line_t;

  typedef enum logic [3:0] {
    SLOT_NONE       = 4'd0,
    SLOT_CALL       = 4'd1,
    SLOT_ICALL      = 4'd2,
    SLOT_RET        = 4'd3,
    SLOT_JUMP       = 4'd4,
    SLOT_IJUMP      = 4'd5,
    SLOT_COND_PREV  = 4'd6,
    SLOT_COND_SAME  = 4'd7,
    SLOT_COND_NEXT  = 4'd8,
    SLOT_COND_NEXT2 = 4'd9,
    SLOT_COND_LONG  = 4'd10,
    SLOT_CORET      = 4'd11
  } slot_type_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  // Back-end redirect kinds
  typedef enum logic [2:0] {
    RD_BRANCH   = 3'd0,
    RD_TRAP     = 3'd1,
    RD_TRAP_RET = 3'd2,
    RD_FENCE_I  = 3'd3,
    RD_SFENCE   = 3'd4
  } rd_kind_e;

  typedef enum logic [1:0] {
    SRC_BE    = 2'd0,
    SRC_DEC   = 2'd1,
    SRC_ALIGN = 2'd2
  } rd_src_e;

  // Stack action of one control transfer
  typedef enum logic [1:0] {
    RAS_NONE     = 2'd0,
    RAS_PUSH     = 2'd1,
    RAS_POP      = 2'd2,
    RAS_POP_PUSH = 2'd3
  } ras_op_e;

  // Fault code of one halfword on the fetch path
  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_ACCESS = 2'd1,
    FAULT_PAGE   = 2'd2
  } fault_e;

  typedef struct packed {
    logic [FTQ_ENTRY_W-1:0] entry;
    logic                   pos;
  } ftq_idx_t;

  typedef struct packed {
    logic [SLOT_CNT_W-1:0] nt_count;
    logic                  taken;
  } hist_upd_t;

  typedef struct packed {
    logic       valid;
    logic [4:0] cause;
    logic       upper;
  } exc_t;

  typedef struct packed {
    logic              addr_valid;
    logic [XLEN-1:0]   addr;
    logic              asid_valid;
    logic [ASID_W-1:0] asid;
  } sfence_t;

  // Redirect from the back end
  typedef struct packed {
    rd_kind_e        kind;
    ftq_idx_t        ftq;
    slot_t           slot;
    logic            taken;
    logic            after;
    logic [XLEN-1:0] target;
    priv_e           priv;
    sfence_t         sfence;
  } be_redirect_t;

  // Redirect raised inside the front end by align or decode
  typedef struct packed {
    logic       valid;
    ftq_idx_t   ftq;
    slot_t      slot;
    logic       taken;
    logic       refetch;
    logic [1:0] clear_slots;
    ras_op_e    ras_op;
    pc_t        target;
  } int_redirect_t;

  // Arbitrated redirect, in the cycle it arrives
  typedef struct packed {
    logic            valid;
    rd_src_e         src;
    rd_kind_e        kind;
    ftq_idx_t        ftq;
    slot_t           slot;
    logic            taken;
    logic            after;
    logic            refetch;
    logic [1:0]      clear_slots;
    ras_op_e         ras_op;
    logic [XLEN-1:0] target;
    priv_e           priv;
    sfence_t         sfence;
  } redirect_t;

  // Restart of prediction and fetch after a redirect
  typedef struct packed {
    logic            valid;
    pc_t             pc;
    ftq_idx_t        ftq;
    logic            bad;
    logic [XLEN-1:0] bad_pc;
    logic [4:0]      bad_cause;
  } restart_t;

  typedef struct packed {
    logic [11:0]     addr;
    logic [XLEN-1:0] data;
  } csr_write_t;

  // History snapshot used to index the tables for one lookup
  typedef struct packed {
    logic [GHIST_PTR_W-1:0]                 ptr;
    logic [TAGE_TABLES-1:0][TAGE_IDX_W-1:0] fold_idx;
    logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0] fold_tag;
    logic [TAGE_TABLES-1:0][TAGE_TAG_W-2:0] fold_tag2;
    logic [PHIST_W-1:0]                     phist;
    logic [IPATH_W-1:0]                     ipath;
  } hist_snap_t;

  // What one taken target adds to the path histories
  typedef struct packed {
    logic [IND_HASH_W-1:0] hash;
    logic [1:0]            path;
  } path_bits_t;

  typedef logic [IND_HASH_W-1:0] ind_link_t;

  function automatic ind_link_t ind_hash_of(logic [16:1] target);
    return target[8:1] ^ target[16:9];
  endfunction

  function automatic path_bits_t path_bits_of(logic [16:1] target);
    path_bits_t bits;
    bits.hash = ind_hash_of(target);
    bits.path = target[2:1];
    return bits;
  endfunction

  // Indirect-table term for the block before the looked-up one, zero for a restart block
  function automatic ind_link_t ind_link_of(logic valid, logic [16:1] prior_start);
    return valid ? ind_hash_of(prior_start) : '0;
  endfunction

  typedef logic [TAGE_IDX_W-1:0] dir_link_t;

  // Select table entry: how the block after the next one is found
  typedef enum logic [2:0] {
    SEL_FALL  = 3'd0,
    SEL_PREV  = 3'd1,
    SEL_SAME  = 3'd2,
    SEL_NEXT  = 3'd3,
    SEL_NEXT2 = 3'd4,
    SEL_LONG  = 3'd5,
    SEL_RAS   = 3'd6
  } sel_code_e;

  typedef struct packed {
    logic                  valid;
    sel_code_e             code;
    logic                  line;
    logic [NEAR_OFF_W-1:0] offset;
    hist_upd_t             upd;
    logic [SEL_CONF_W-1:0] conf;
    logic [SEL_TAG_W-1:0]  tag;
  } sel_entry_t;

  typedef struct packed {
    logic [SEL_TABLE_W-1:0] table_id;
    logic [SEL_IDX_W-1:0]   row;
  } sel_key_t;

  typedef struct packed {
    logic       valid;
    sel_key_t   key;
    sel_entry_t entry;
  } sel_write_t;

  // Tagged-table index term for the two blocks a lookup's history lags: the length of the older
  // one's update and the newer one's update
  function automatic dir_link_t dir_link_of(logic [SLOT_CNT_W-1:0] older_len, hist_upd_t newer);
    return {older_len, newer.nt_count} ^ {newer.taken, {(TAGE_IDX_W - 1) {1'b0}}};
  endfunction

  // Select entry of a block: table by start bits 4:2, row by start bits 22:5,
  // the folded global history and low path history bits of the block's snapshot
  // (fold_idx[SEL_HIST_FOLD] and phist) and the link of its lookup. The link's
  // top bit, which carries the newer block's taken bit, goes onto bit 4 beside
  // the rarely set top bit of its not-taken count.
  function automatic sel_key_t sel_key_of(logic [22:2] start, logic [SEL_IDX_W-1:0] fold,
                                          logic [SEL_IDX_W-1:0] path, dir_link_t link);
    sel_key_t key;
    key.table_id = start[4:2];
    key.row = start[13:5] ^ start[22:14] ^ fold ^ path ^ link[SEL_IDX_W-1:0] ^
        SEL_IDX_W'({link[TAGE_IDX_W-1], 4'b0});
    return key;
  endfunction

  // Exit term of a select tag: the block's claimed history update, its not-taken count on the low
  // bits and its exit direction on the top bit
  localparam int SEL_EXITS = 2 ** SEL_TAG_W;

  function automatic logic [SEL_TAG_W-1:0] sel_exit_of(hist_upd_t upd);
    return {upd.taken ^ upd.nt_count[SLOT_CNT_W-1], upd.nt_count[SEL_TAG_W-2:0]};
  endfunction

  // Own select tag of a block, from its start and the exit term of its own exit, so that every
  // history context of one block carries the same tag while passes of a loop's last block that
  // leave it by another branch or by falling through keep their codes apart. A hash of 0 takes 31.
  function automatic logic [SEL_TAG_W-1:0] sel_tag_from(logic [19:5] start,
                                                        logic [SEL_TAG_W-1:0] exit_term);
    logic [SEL_TAG_W-1:0] hash;
    hash = start[9:5] ^ start[14:10] ^ start[19:15] ^ exit_term;
    return (hash == '0) ? '1 : hash;
  endfunction

  function automatic logic [SEL_TAG_W-1:0] sel_tag_of(logic [19:5] start, hist_upd_t upd);
    return sel_tag_from(start, sel_exit_of(upd));
  endfunction

  // An entry serves a block leaving by one exit when it carries the block's own tag for that exit
  // or the exit's shared tag, which is the exit term itself
  function automatic logic sel_tag_match(logic [SEL_TAG_W-1:0] entry_tag, logic [19:5] start,
                                         logic [SEL_TAG_W-1:0] exit_term);
    return (entry_tag == sel_tag_from(start, exit_term)) || (entry_tag == exit_term);
  endfunction

  // Lookup issued in P0, one or two blocks. A pair predicted from a block X
  // carries X's start, X's claimed history update, X's select key and the
  // history update of block 0 with which block 1 was chosen.
  typedef struct packed {
    logic            valid;
    logic [1:0]      blk_valid;
    pc_t [1:0]       start;
    logic [1:0][1:0] clear_slots;
    logic            pred_valid;
    pc_t             pred_start;
    hist_upd_t       pred_upd;
    sel_key_t        sel_key;
    hist_upd_t       sel_upd;
  } p0_lookup_t;

  // Link of each block of a pair, as the tagged tables and the select tables take it. For B1 the
  // older block's length is the step between the pair's two snapshots, and a restart block has
  // none.
  function automatic dir_link_t [1:0] pair_links_of(
      logic pred_valid, hist_upd_t pred_upd, hist_upd_t sel_upd, logic [SLOT_CNT_W-1:0] first_ptr,
      logic [SLOT_CNT_W-1:0] second_ptr);
    dir_link_t [1:0] link;
    link[0] = pred_valid ? dir_link_of(second_ptr - first_ptr, pred_upd) : '0;
    link[1] = dir_link_of(SLOT_CNT_W'(pred_upd.nt_count + SLOT_CNT_W'(pred_upd.taken)), sel_upd);
    return link;
  endfunction

  // Target array result of one block, registered into P2
  typedef struct packed {
    logic                             hit;
    logic [BTB_WAY_W-1:0]             way;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    pc_t                              long_target;
    slot_t                            long_slot;
    pc_t                              second_target;
    line_t [4:0]                      lines;
    pc_t                              fall_through;
    logic [SLOT_CNT_W-1:0]            nslots;
    logic [SLOT_W-1:0]                line_cross;
  } btb_result_t;

  // L0 entry contents: the pair that follows a block
  typedef struct packed {
    logic [1:0]      blk_valid;
    pc_t [1:0]       start;
    hist_upd_t [1:0] upd;
  } l0_pair_t;

  typedef struct packed {
    logic     hit;
    l0_pair_t pair;
  } l0_result_t;

  typedef struct packed {
    logic     valid;
    pc_t      key;
    l0_pair_t pair;
  } l0_write_t;

  // Indirect table result of one block, registered into P2
  typedef struct packed {
    logic hit;
    pc_t  target;
  } ind_result_t;

  // Return stack view for P2: the three entries on top of the speculative stack
  typedef struct packed {pc_t [2:0] top;} ras_top_t;

  // Stack operation made by P2 for one predicted block
  typedef struct packed {
    logic     valid;
    ras_op_e  op;
    pc_t      ret_addr;
    ftq_idx_t ftq;
  } ras_spec_op_t;

  // Stack recovery after a redirect
  typedef struct packed {
    logic     valid;
    ftq_idx_t ftq;
    ras_op_e  op;
    pc_t      ret_addr;
  } ras_recover_t;

  // Empty block of a bad restart, in the cycle lk_hist writes its recovery entry
  typedef struct packed {
    logic     valid;
    ftq_idx_t ftq;
  } ras_bad_t;

  // Stack operation of one retired block
  typedef struct packed {
    logic    valid;
    ras_op_e op;
    pc_t     ret_addr;
  } ras_commit_t;

  // Direction of every slot of one block and the tagged entries behind it, with the link its
  // tagged indices took
  typedef struct packed {
    logic [SLOTS-1:0]            taken;
    logic [SLOTS-1:0]            alt_taken;
    logic [SLOTS-1:0][2:0]       provider;
    logic [SLOTS-1:0][2:0]       prov_ctr;
    logic [TAGE_TABLES-1:0]      tag_hit;
    logic [TAGE_TABLES-1:0][1:0] u;
    dir_link_t                   link;
  } dir_pred_t;

  // Alternate outcome of a block's last conditional at or before its exit
  typedef struct packed {
    logic       valid;
    slot_t      slot;
    logic       taken;
    hist_upd_t  cut_upd;
    pc_t        cut_next;
    sel_entry_t repl;
    pc_t        repl_next;
  } alt_t;

  // Full prediction of one block, written from P2 into the FTQ
  typedef struct packed {
    logic                   valid;
    pc_t                    start;
    logic [SLOT_CNT_W-1:0]  nslots;
    logic                   exit_valid;
    slot_t                  exit_slot;
    pc_t                    next;
    hist_upd_t              upd;
    ras_op_e                ras_op;
    slot_type_e [SLOTS-1:0] types;
    dir_pred_t              dir;
    logic                   btb_hit;
    logic [BTB_WAY_W-1:0]   btb_way;
    logic                   ind_hit;
    pc_t                    second_target;
    hist_snap_t             snap;
    alt_t                   alt;
  } pred_block_t;

  // Correction from P2 into the P0 mux: an override or a misselect restart
  typedef struct packed {
    logic       valid;
    logic       misselect;
    logic [1:0] blk_valid;
    pc_t [1:0]  start;
    pc_t        pred_start;
    hist_upd_t  pred_upd;
    sel_key_t   sel_key;
    hist_upd_t  sel_upd;
  } p2_correct_t;

  // Select reads of P0: a restart read of the restart select entry at pc on B1's copy, and the
  // finished key of each copy, which is the restart key there in a restart read and the lookup's
  // keys otherwise
  typedef struct packed {
    logic           valid;
    pc_t            pc;
    sel_key_t [1:0] key;
  } restart_rd_t;

  // Second block of a restart pair, given by the restart select entry one
  // cycle after the restart
  typedef struct packed {
    logic      valid;
    pc_t       start;
    hist_upd_t upd;
  } restart_c2_t;

  // Restart select entry of a restart target: its own key with no history
  function automatic sel_key_t restart_key_of(logic [22:2] start);
    return sel_key_of(start, '0, '0, '0);
  endfunction

  // Table update operations from the retire update queue
  typedef struct packed {
    logic             valid;
    pc_t              start;
    logic [SLOTS-1:0] cond;
    logic [SLOTS-1:0] taken;
    hist_snap_t       snap;
    logic [SLOTS-1:0] pred_taken;
    dir_link_t        link;
  } dir_update_t;

  typedef struct packed {
    logic                             valid;
    pc_t                              start;
    logic                             hit;
    logic [BTB_WAY_W-1:0]             way;
    logic [SLOTS-1:0]                 known;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    logic                             long_valid;
    pc_t                              long_target;
    slot_t                            long_slot;
    logic                             second_valid;
    pc_t                              second_target;
  } btb_update_t;

  typedef struct packed {
    logic               valid;
    pc_t                start;
    logic [IPATH_W-1:0] ipath;
    ind_link_t          link;
    pc_t                target;
  } ind_update_t;

  // Reset walk over every table row
  typedef struct packed {
    logic                  valid;
    logic [WALK_ROW_W-1:0] row;
  } walk_t;

  // FTQ pair handed to the fetch pipeline. The second block of a restart
  // entry goes alone, as block 0 of the request with first_pos set.
  typedef struct packed {
    logic                   valid;
    logic [FTQ_ENTRY_W-1:0] entry;
    logic [1:0]             blk_valid;
    pc_t [1:0]              start;
    logic                   first_pos;
  } fetch_req_t;

  // Prediction of one block as align and decode read it from the FTQ
  typedef struct packed {
    logic                   valid;
    pc_t                    start;
    logic [SLOT_CNT_W-1:0]  nslots;
    logic                   exit_valid;
    slot_t                  exit_slot;
    pc_t                    next;
    ras_op_e                ras_op;
    slot_type_e [SLOTS-1:0] types;
  } ftq_pred_t;

  // Actual slot contents of one block, found by align
  typedef struct packed {
    logic                             valid;
    ftq_idx_t                         ftq;
    logic [SLOTS-1:0]                 known;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    logic                             long_valid;
    pc_t                              long_target;
    slot_t                            long_slot;
  } align_actual_t;

  // Prefetch probe of one line
  typedef struct packed {
    logic  valid;
    line_t line;
  } probe_t;

  // ITLB lookup and result
  typedef struct packed {
    logic             valid;
    logic             va_hi;
    logic [VPN_W-1:0] vpn;
  } tlb_lookup_t;

  typedef struct packed {
    logic             hit;
    logic [PPN_W-1:0] ppn;
    fault_e           fault;
  } tlb_result_t;

  typedef struct packed {
    logic             valid;
    logic [VPN_W-1:0] vpn;
  } tlb_miss_t;

  // Fetched block from F2: halfwords aligned to the block start
  typedef struct packed {
    logic                   valid;
    ftq_idx_t               ftq;
    pc_t                    start;
    logic [SLOTS-1:0][15:0] half;
    logic [SLOTS-1:0]       half_valid;
    fault_e [SLOTS-1:0]     fault;
  } fetch_block_t;

  // One instruction from the align buffer to decode
  typedef struct packed {
    pc_t         pc;
    logic        rvc;
    logic [31:0] raw;
    ftq_idx_t    ftq;
    slot_t       slot;
    logic        is_exit;
    pc_t         pred_next;
    exc_t        exc;
  } inst_t;

  // Decoded micro-op classes
  typedef enum logic [4:0] {
    UOP_ALU      = 5'd0,
    UOP_ALUW     = 5'd1,
    UOP_LUI      = 5'd2,
    UOP_AUIPC    = 5'd3,
    UOP_BRANCH   = 5'd4,
    UOP_JAL      = 5'd5,
    UOP_JALR     = 5'd6,
    UOP_LOAD     = 5'd7,
    UOP_STORE    = 5'd8,
    UOP_MUL      = 5'd9,
    UOP_DIV      = 5'd10,
    UOP_AMO      = 5'd11,
    UOP_LR       = 5'd12,
    UOP_SC       = 5'd13,
    UOP_FENCE    = 5'd14,
    UOP_FENCE_I  = 5'd15,
    UOP_CSR      = 5'd16,
    UOP_ECALL    = 5'd17,
    UOP_EBREAK   = 5'd18,
    UOP_XRET     = 5'd19,
    UOP_WFI      = 5'd20,
    UOP_SFENCE   = 5'd21,
    UOP_FLOAD    = 5'd22,
    UOP_FSTORE   = 5'd23,
    UOP_FPU      = 5'd24,
    UOP_FMA      = 5'd25,
    UOP_FDIVSQRT = 5'd26,
    UOP_FMV      = 5'd27,
    UOP_FCVT     = 5'd28,
    UOP_ILLEGAL  = 5'd31
  } uop_class_e;

  // Micro-op packet to rename
  typedef struct packed {
    logic [XLEN-1:0] pc;
    logic [XLEN-1:0] pred_next;
    ftq_idx_t        ftq;
    slot_t           slot;
    logic            rvc;
    logic [31:0]     raw;
    logic [31:0]     inst;
    uop_class_e      cls;
    logic [2:0]      funct3;
    logic [6:0]      funct7;
    logic [4:0]      rd;
    logic [4:0]      rs1;
    logic [4:0]      rs2;
    logic [4:0]      rs3;
    logic            rd_valid;
    logic            rs1_valid;
    logic            rs2_valid;
    logic            rs3_valid;
    logic            rd_fp;
    logic            rs1_fp;
    logic            rs2_fp;
    logic [XLEN-1:0] imm;
    exc_t            exc;
  } uop_t;

  // AXI4 read channels
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // L2 TLB request and response
  typedef struct packed {
    logic [L2TLB_ID_W-1:0] id;
    logic [VPN_W-1:0]      vpn;
    logic [ASID_W-1:0]     asid;
  } l2tlb_req_t;

  typedef struct packed {
    logic [L2TLB_ID_W-1:0] id;
    logic                  fault;
    logic [1:0]            level;
    logic [PPN_W-1:0]      ppn;
    logic                  g;
    logic                  u;
    logic                  x;
    logic                  r;
  } l2tlb_resp_t;

  // FTQ view of one block for redirect recovery
  typedef struct packed {
    pc_t                    start;
    logic [SLOT_CNT_W-1:0]  nslots;
    logic [SLOTS-1:0]       cond;
    slot_type_e [SLOTS-1:0] types;
    logic                   exit_valid;
    slot_t                  exit_slot;
  } ftq_recover_t;

  // One retired block handed to the update queue
  typedef struct packed {
    logic                             valid;
    ftq_idx_t                         ftq;
    pc_t                              start;
    logic [SLOT_CNT_W-1:0]            nslots;
    slot_type_e [SLOTS-1:0]           pred_types;
    dir_pred_t                        pred_dir;
    logic                             btb_hit;
    logic [BTB_WAY_W-1:0]             btb_way;
    logic                             ind_hit;
    pc_t                              pred_second_target;
    hist_snap_t                       snap;
    alt_t                             alt;
    logic                             alt_hit;
    logic                             pred_exit_valid;
    slot_t                            pred_exit_slot;
    pc_t                              pred_next;
    logic [SLOTS-1:0]                 known;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    logic                             long_valid;
    pc_t                              long_target;
    slot_t                            long_slot;
    logic                             exit_valid;
    slot_t                            exit_slot;
    logic                             exit_taken;
    pc_t                              next;
  } retire_block_t;

  // Event pulses for the core's counters
  typedef struct packed {
    logic misselect;
    logic override;
    logic redirect_be;
    logic redirect_dec;
    logic redirect_align;
    logic icache_miss;
    logic itlb_miss;
    logic parity;
    logic bank_conflict;
  } events_t;

  // PMA regions: executable ranges below 2^39
  localparam int PMA_REGIONS = 2;
  localparam logic [PADDR_W-1:0] PMA_BASE[PMA_REGIONS] = '{
      56'h0000_0000_0000_1000,
      56'h0000_0000_8000_0000
  };
  localparam logic [PADDR_W-1:0] PMA_SIZE[PMA_REGIONS] = '{
      56'h0000_0000_0000_1000,
      56'h0000_0000_8000_0000
  };

  // Slot-type helpers
  function automatic logic is_cond(slot_type_e t);
    return t inside {SLOT_COND_PREV, SLOT_COND_SAME, SLOT_COND_NEXT, SLOT_COND_NEXT2,
                     SLOT_COND_LONG};
  endfunction

  function automatic logic is_uncond(slot_type_e t);
    return t inside {SLOT_CALL, SLOT_ICALL, SLOT_RET, SLOT_JUMP, SLOT_IJUMP, SLOT_CORET};
  endfunction

  function automatic ras_op_e slot_ras_op(slot_type_e t);
    case (t)
      SLOT_CALL, SLOT_ICALL: return RAS_PUSH;
      SLOT_RET: return RAS_POP;
      SLOT_CORET: return RAS_POP_PUSH;
      default: return RAS_NONE;
    endcase
  endfunction

endpackage
