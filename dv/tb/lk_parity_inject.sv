// Cache parity injection and checks of the top-level testbench

module lk_parity_inject
  import lk_pkg::*;
#(
    parameter string ICACHE_PATH = "tb_ifu.u_dut.u_icache"
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_arvalid,
    input logic                         i_arready,
    input axi_ar_t                      i_ar,
    input logic                         i_rvalid,
    input logic                         i_rready,
    input axi_r_t                       i_r,
    input logic                         i_redirect_valid,
    input be_redirect_t                 i_redirect,
    input logic                         i_csr_valid,
    input csr_write_t                   i_csr,
    input uop_t         [DEC_WIDTH-1:0] i_uop,
    input logic         [DEC_WIDTH-1:0] i_uop_valid,
    input events_t                      i_events
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int PLN_W = PADDR_W - PAGE_OFF_W;
  localparam int LINE_BITS = 512;
  localparam int HALF_BITS = 256;
  localparam int INSTALL_CHECK_DELAY = 32;
  localparam int PENDING_LIMIT_MIN = 2000;
  localparam int SET_COLUMN = 4;
  localparam string DATA_MACRO_FORMAT =
      "u_data.g_bank[%0d].g_way[%0d].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro";
  localparam string TAG_MACRO_FORMAT =
      "u_data.g_tag_bank[%0d].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro";

  typedef logic [PADDR_W-LINE_OFF_W-1:0] pline_t;

  typedef enum int {
    INJ_IDLE,
    INJ_WAIT,
    INJ_DETECTED
  } inj_state_e;

  typedef struct {
    pline_t line;
    int fences;
    bit bad;
    int beat;
    logic [LINE_BITS-1:0] data;
  } fill_t;

  typedef struct {
    pline_t line;
    longint due;
    logic [LINE_BITS-1:0] data;
  } install_check_t;

  // Settings
  int every;
  int pending_limit;
  int unsigned rng;
  bit enabled;

  // Cache contents as the ports show them: lines installed per set since the last fence.i
  fill_t fills[IDS];
  bit fill_busy[IDS];
  longint installed_at[pline_t];
  int set_lines[int][pline_t];
  install_check_t checks_due[$];
  int fences;
  priv_e priv;
  logic [3:0] satp_mode;
  bit sv39_seen;
  longint cycle;

  // The injection in flight
  inj_state_e state;
  pline_t inj_line;
  bit inj_tag;
  int inj_half;
  int inj_index;
  logic [IC_WAYS-1:0] inj_ways;
  int want_half;
  longint inj_cycle;
  bit redirect_since;
  longint next_inject;
  longint last_pc;
  bit last_pc_valid;

  // Counts
  int injections;
  int data_injections;
  int tag_injections;
  int events;
  int refilled;
  int delivered_after;
  int dropped_fence;
  int dropped_unfetched;
  int orphans;
  int orphan_events;
  int undone;
  int skipped;
  int placements;
  int failures;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) $error("lk_parity_inject: cycle %0d: %s", cycle, message);
    $display("tb_ifu: FAIL parity cycle %0d: %s", cycle, message);
  endfunction

  // Array access at the paths of the specification
  function automatic string data_macro(int bank, int way);
    return {ICACHE_PATH, ".", $sformatf(DATA_MACRO_FORMAT, bank, way)};
  endfunction

  function automatic string tag_macro(int tag_bank);
    return {ICACHE_PATH, ".", $sformatf(TAG_MACRO_FORMAT, tag_bank)};
  endfunction

  // The set is indexed by virtual address bits 13:6. Once Sv39 has been on, bits 13:12 may
  // differ from the physical ones, so a line may sit in any set of its column.
  function automatic int set_of(pline_t line);
    return int'(line[IC_SET_W-1:0]);
  endfunction

  function automatic int candidate_set(pline_t line, int index);
    return (sv39_seen ? index : int'(line[IC_SET_W-1:IC_SET_W-2])) * 64 + int'(line[5:0]);
  endfunction

  function automatic int candidates();
    return sv39_seen ? SET_COLUMN : 1;
  endfunction

  function automatic logic [PLN_W-1:0] tag_of(int set, int way);
    logic [HALF_BITS-1:0] row;
    row = tb_ifu.u_dut.u_icache.u_tb_arrays.tag_read(set % IC_TAG_BANKS, set / 4);
    return row[PLN_W*way+:PLN_W];
  endfunction

  function automatic int bank_of(int set, int half);
    return 2 * (set % 4) + half;
  endfunction

  function automatic logic [HALF_BITS-1:0] half_of(int set, int way, int half);
    return tb_ifu.u_dut.u_icache.u_tb_arrays.data_read(bank_of(set, half), way, set / 4);
  endfunction

  // Flip the bit of the current injection in one way
  function automatic void flip(int set, int way);
    logic [HALF_BITS-1:0] row;
    if (inj_tag) begin
      row = tb_ifu.u_dut.u_icache.u_tb_arrays.tag_read(set % IC_TAG_BANKS, set / 4);
      row[PLN_W*way+inj_index] = !row[PLN_W*way+inj_index];
      tb_ifu.u_dut.u_icache.u_tb_arrays.tag_write(set % IC_TAG_BANKS, set / 4, row);
    end else begin
      row = tb_ifu.u_dut.u_icache.u_tb_arrays.data_read(bank_of(set, inj_half), way, set / 4);
      row[inj_index] = !row[inj_index];
      tb_ifu.u_dut.u_icache.u_tb_arrays.data_write(bank_of(set, inj_half), way, set / 4, row);
    end
  endfunction

  function automatic logic [IC_WAYS-1:0] ways_holding(pline_t line, int set);
    logic [IC_WAYS-1:0] ways;
    for (int way = 0; way < IC_WAYS; way++) begin
      ways[way] = tag_of(set, way) == line[PADDR_W-LINE_OFF_W-1:PAGE_OFF_W-LINE_OFF_W];
    end
    return ways;
  endfunction

  // No way can have been reused: at most four lines came into each set the line may sit in
  // since the last fence.i
  function automatic bit surely_cached(pline_t line);
    for (int index = 0; index < candidates(); index++) begin
      int set;
      set = candidate_set(line, index);
      if (!set_lines.exists(
              set
          ) || !set_lines[set].exists(
              line
          ) || set_lines[set].size() > IC_WAYS) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // A check of an earlier install is void once the line is flipped or fetched again
  function automatic void forget_checks(pline_t line);
    install_check_t keep[$];
    foreach (checks_due[index])
    if (checks_due[index].line != line) keep.push_back(checks_due[index]);
    checks_due = keep;
  endfunction

  function automatic void forget_all();
    set_lines.delete();
    installed_at.delete();
    checks_due.delete();
  endfunction

  function automatic void install(pline_t line, logic [LINE_BITS-1:0] data);
    for (int index = 0; index < candidates(); index++)
    set_lines[candidate_set(line, index)][line] = 1;
    installed_at[line] = cycle;
    checks_due.push_back('{line: line, due: cycle + longint'(INSTALL_CHECK_DELAY), data: data});
  endfunction

  // Installed lines must be found where the specification places them
  function automatic void check_install(install_check_t check);
    bit tag_found;
    bit data_found;
    if (!surely_cached(check.line)) return;
    placements++;
    tag_found  = 0;
    data_found = 0;
    for (int index = 0; index < candidates(); index++) begin
      logic [IC_WAYS-1:0] ways;
      int set;
      set  = candidate_set(check.line, index);
      ways = ways_holding(check.line, set);
      for (int way = 0; way < IC_WAYS; way++) begin
        if (ways[way]) begin
          tag_found = 1;
          if (half_of(
                  set, way, 0
              ) == check.data[0+:HALF_BITS] && half_of(
                  set, way, 1
              ) == check.data[HALF_BITS+:HALF_BITS]) begin
            data_found = 1;
          end
        end
      end
    end
    if (!tag_found) begin
      fail($sformatf(
           "line %h installed at cycle %0d has no way with its tag in %s row %0d",
           {
             check.line, 6'd0
           },
           installed_at[check.line],
           tag_macro(
               set_of(check.line) % IC_TAG_BANKS
           ),
           set_of(
               check.line
           ) / 4
           ));
    end else if (!data_found) begin
      fail($sformatf(
           "line %h: no way holding its tag holds its refill data at %s row %0d",
           {
             check.line, 6'd0
           },
           data_macro(
               bank_of(set_of(check.line), 0), 0
           ),
           set_of(
               check.line
           ) / 4
           ));
    end
  endfunction

  // Flip one bit of the tag or of one half-line in every way that holds the line's tag. Only
  // one of them is valid; the others are stale copies from before a fence.i.
  function automatic bit inject(pline_t line);
    logic [IC_WAYS-1:0] ways;
    int half;
    int index;
    ways = ways_holding(line, set_of(line));
    if (ways == '0) begin
      fail($sformatf(
           "line %h is cached but no way of set %0d holds its tag", {line, 6'd0}, set_of(line)));
      return 0;
    end
    inj_tag = next_random() % 2 == 1;
    half = want_half >= 0 ? want_half : int'(next_random() % 2);
    inj_half = half;
    index = int'(next_random() % (inj_tag ? PLN_W : HALF_BITS));
    inj_index = index;
    inj_ways = ways;
    for (int way = 0; way < IC_WAYS; way++) if (ways[way]) flip(set_of(line), way);
    injections++;
    if (inj_tag) tag_injections++;
    else data_injections++;
    return 1;
  endfunction

  // Put back a flip that was not read for long, if its ways still hold the line
  function automatic bit undo();
    int set;
    logic [PLN_W-1:0] number;
    set = set_of(inj_line);
    number = inj_line[PADDR_W-LINE_OFF_W-1:PAGE_OFF_W-LINE_OFF_W];
    for (int way = 0; way < IC_WAYS; way++) begin
      if (inj_ways[way] && tag_of(
              set, way
          ) != (inj_tag ? number ^ (PLN_W'(1) << inj_index) : number))
        return 0;
    end
    for (int way = 0; way < IC_WAYS; way++) if (inj_ways[way]) flip(set, way);
    undone++;
    return 1;
  endfunction

  function automatic bit bare();
    return !(satp_mode == 4'd8 && priv != PRIV_M);
  endfunction

  function automatic pline_t line_of_pc(logic [63:0] pc);
    return pc[PADDR_W-1:LINE_OFF_W];
  endfunction

  // Pick the line of the newest delivered instruction, else the newest line installed
  function automatic bit pick_line(output pline_t line);
    longint newest;
    want_half = -1;
    if (last_pc_valid && bare() && surely_cached(line_of_pc(last_pc))) begin
      line = line_of_pc(last_pc);
      want_half = int'(last_pc[5]);
      return 1;
    end
    newest = -1;
    foreach (installed_at[candidate]) begin
      if (installed_at[candidate] > newest && surely_cached(candidate)) begin
        newest = installed_at[candidate];
        line   = candidate;
      end
    end
    return newest >= 0;
  endfunction

  task automatic reset_state();
    forget_all();
    foreach (fill_busy[id]) fill_busy[id] = 0;
    fences = 0;
    priv = PRIV_M;
    satp_mode = 4'd0;
    sv39_seen = 0;
    state = INJ_IDLE;
    orphans = 0;
    last_pc_valid = 0;
    next_inject = cycle + longint'(every);
  endtask

  initial begin
    int seed;
    every = 0;
    seed  = 1;
    void'($value$plusargs("PARITY_EVERY=%d", every));
    void'($value$plusargs("PARITY_SEED=%d", seed));
    enabled = every > 0;
    pending_limit = 20 * every > PENDING_LIMIT_MIN ? 20 * every : PENDING_LIMIT_MIN;
    rng = seed == 0 ? 32'h1 : 32'(seed);
    cycle = 0;
    injections = 0;
    data_injections = 0;
    tag_injections = 0;
    events = 0;
    refilled = 0;
    delivered_after = 0;
    dropped_fence = 0;
    dropped_unfetched = 0;
    orphan_events = 0;
    undone = 0;
    skipped = 0;
    placements = 0;
    failures = 0;
    reset_state();
  end

  // Port traffic of the cycle that just ended
  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reset_state();
    end else begin
      bit fence_now;
      fence_now = i_redirect_valid && i_redirect.kind == RD_FENCE_I;

      // Parity events, ahead of a refill they start in the same cycle
      if (i_events.parity) begin
        events++;
        if (state == INJ_WAIT) begin
          state = INJ_DETECTED;
          redirect_since = 0;
        end else if (orphans > 0) begin
          orphans--;
          orphan_events++;
        end else fail("parity event with no flipped bit in a valid way");
      end

      // Refills
      if (i_rvalid && i_rready) begin
        int id;
        id = int'(i_r.id);
        if (fill_busy[id]) begin
          fills[id].data[128*fills[id].beat+:128] = i_r.data;
          fills[id].beat++;
          if (i_r.resp != 2'b00) fills[id].bad = 1;
          if (i_r.last) begin
            if (!fills[id].bad && fills[id].fences == fences && !fence_now) begin
              install(fills[id].line, fills[id].data);
            end
            fill_busy[id] = 0;
          end
        end
      end
      if (i_arvalid && i_arready) begin
        pline_t line;
        line = i_ar.addr[PADDR_W-1:LINE_OFF_W];
        fills[int'(i_ar.id)] = '{line: line, fences: fences, bad: 0, beat: 0, data: '0};
        fill_busy[int'(i_ar.id)] = 1;
        forget_checks(line);
        if (state == INJ_WAIT && line == inj_line) begin
          fail($sformatf(
               "refill of line %h injected at cycle %0d, with no parity event",
               {
                 line, 6'd0
               },
               inj_cycle
               ));
          state = INJ_IDLE;
        end else if (state == INJ_DETECTED && line == inj_line) begin
          refilled++;
          state = INJ_IDLE;
        end
      end

      // Delivered instructions read after a back-end redirect that followed the flip, or the
      // event. A data flip is found only by a read of its own half-line.
      for (int lane = 0; lane < DEC_WIDTH; lane++) begin
        if (i_uop_valid[lane] && !i_uop[lane].exc.valid && !i_redirect_valid) begin
          last_pc = i_uop[lane].pc;
          last_pc_valid = 1;
          if (state != INJ_IDLE && redirect_since && bare() && line_of_pc(
                  i_uop[lane].pc
              ) == inj_line &&
                  (inj_tag || state == INJ_DETECTED || int'(i_uop[lane].pc[5]) == inj_half)) begin
            delivered_after++;
            fail($sformatf(
                 "pc %h delivered from line %h injected at cycle %0d, %s",
                 i_uop[lane].pc,
                 {
                   inj_line, 6'd0
                 },
                 inj_cycle,
                 state == INJ_WAIT ? "with no parity event" : "with no refill"
                 ));
            state = INJ_IDLE;
          end
        end
      end

      // Redirects, privilege and satp
      if (i_redirect_valid) begin
        priv = i_redirect.priv;
        redirect_since = 1;
        if (fence_now) begin
          fences++;
          set_lines.delete();
          orphans = 0;
          if (state != INJ_IDLE) begin
            dropped_fence++;
            state = INJ_IDLE;
          end
        end
      end
      if (i_csr_valid && i_csr.addr == CSR_SATP) begin
        satp_mode = i_csr.data[63:60];
        if (satp_mode == 4'd8) sv39_seen = 1;
      end

    end
  end

  // Array reads and flips happen between edges, away from the macros' own accesses
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      // A flip whose line was not read for long is put back. If its way moved on it stays, may
      // still meet one event, and stops further flips until a fence.i.
      if (state != INJ_IDLE && cycle > inj_cycle + longint'(pending_limit)) begin
        if (state == INJ_WAIT && !undo()) orphans++;
        dropped_unfetched++;
        state = INJ_IDLE;
      end

      while (checks_due.size() != 0 && checks_due[0].due <= cycle) begin
        check_install(checks_due.pop_front());
      end

      if (enabled && state == INJ_IDLE && orphans == 0 && cycle >= next_inject && !sv39_seen) begin
        pline_t line;
        if (pick_line(line) && inject(line)) begin
          forget_checks(line);
          inj_line = line;
          inj_cycle = cycle;
          redirect_since = 0;
          state = INJ_WAIT;
        end else begin
          skipped++;
        end
        next_inject = cycle + longint'(every);
      end
    end
  end

  final begin
    $display(
        "tb_ifu: PARITY %0d flips (%0d data, %0d tag), %0d events, %0d refills after an event, %0d dropped by fence.i, %0d not read for long (%0d put back, %0d events later), %0d skipped, %0d installs found in the arrays",
        injections, data_injections, tag_injections, events, refilled, dropped_fence,
        dropped_unfetched, undone, orphan_events, skipped, placements);
    if (placements == 0) fail("no installed line was looked up in the arrays");
    if (enabled && refilled < 5)
      fail($sformatf("only %0d flips were detected and refilled", refilled));
  end

endmodule
