// Types internal to the instruction cache
package lk_icache_pkg;
  import lk_pkg::*;

  // Fetch pipeline
  localparam int IC_ENTRIES = 2;
  localparam int IC_ENTRY_W = 1;
  localparam int IC_PAIR_HALVES = 4;
  localparam int IC_HADDR_W = PC_W - 5;
  localparam int IC_ROW_W = 6;
  localparam int IC_LINE_BITS = 2 * IC_HALF_BITS;
  localparam int IC_PLINE_W = PADDR_W - LINE_OFF_W;
  localparam int IC_TAG_ROW_W = IC_WAYS * IC_TAG_W;
  localparam int IC_PLRU_W = IC_WAYS - 1;
  localparam int IC_EV_W = 3;

  // Parity per 32 data bits
  localparam int IC_WORD_BITS = 32;
  localparam int IC_LINE_WORDS = IC_LINE_BITS / IC_WORD_BITS;
  localparam int IC_HALF_WORDS = IC_HALF_BITS / IC_WORD_BITS;

  // Tag bank row: four tags, one parity bit per tag, then the data parity
  // of every way's line, way-major and in line word order
  localparam int IC_TAG_RAM_W = 256;
  localparam int IC_TAG_PAR_LSB = IC_TAG_ROW_W;
  localparam int IC_DATA_PAR_LSB = 192;

  // Half-line address of half j of a block. The second half never crosses a
  // page because a block is cut at the page end.
  function automatic logic [IC_HADDR_W-1:0] half_addr(logic [IC_HADDR_W-1:0] first, logic j);
    return {first[IC_HADDR_W-1:7], first[6:0] + 7'(j)};
  endfunction

  // Fill buffers: one requester per half-line of a pair, then the probe
  localparam int IC_FILL_W = AXI_ID_W;
  localparam int IC_FILL_REQS = IC_PAIR_HALVES + 1;
  localparam int IC_PROBE_REQ = IC_PAIR_HALVES;

  // State of one half-line of a block in the fetch queue
  typedef enum logic [2:0] {
    HL_DONE = 3'd0,  // data or fault present, or not needed
    HL_PEND = 3'd1,  // waits for a bank read
    HL_READ = 3'd2,  // read issued, resolves in F1
    HL_TLB  = 3'd3,  // ITLB miss, lookup repeats after the miss request
    HL_FILL = 3'd4,  // waits for the data of a fill buffer
    HL_HOLD = 3'd5   // waits until a conflicting fill buffer frees
  } half_state_e;

  // Control of one block in the fetch queue
  typedef struct packed {
    logic                      valid;
    ftq_idx_t                  ftq;
    pc_t                       start;
    logic                      missed;
    fault_e                    fault;
    half_state_e [1:0]         state;
    logic [1:0][IC_FILL_W-1:0] fill;
    logic [1:0]                err;
  } block_ctl_t;

  // Outcome of a cache miss at the fill buffers
  typedef enum logic [1:0] {
    FR_RETRY = 2'd0,
    FR_FILL  = 2'd1,
    FR_HOLD  = 2'd2
  } fill_kind_e;

  typedef struct packed {
    logic                  valid;
    logic [IC_PLINE_W-1:0] pline;
    logic [1:0]            set_hi;
  } fill_req_t;

  typedef struct packed {
    fill_kind_e           kind;
    logic [IC_FILL_W-1:0] id;
  } fill_resp_t;

  // Completion of a fill buffer, in the cycle it writes the cache
  typedef struct packed {
    logic                 valid;
    logic [IC_FILL_W-1:0] id;
    logic                 err;
    logic                 dropped;
    logic [IC_SET_W-1:0]  set;
    logic [PPN_W-1:0]     ppn;
  } fill_done_t;

  // Replacement touch of one way
  typedef struct packed {
    logic                valid;
    logic [IC_SET_W-1:0] set;
    logic [IC_WAY_W-1:0] way;
  } way_touch_t;

  // Ways of one set found bad by a read
  typedef struct packed {
    logic [IC_SET_W-1:0] set;
    logic [IC_WAYS-1:0]  ways;
  } way_inval_t;

endpackage
