// Cache parity injection and checks of the top-level testbench

module lk_parity_inject
  import lk_pkg::*;
  import lk_tb_pkg::*;
#(
    parameter string ICACHE_PATH = "tb_ifu.u_dut.u_icache"
) (
          lk_ifu_ports.monitor       ports,
    input pred_block_t         [1:0] i_p2_pred
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int PLN_W = PADDR_W - PAGE_OFF_W;
  localparam int LINE_BITS = 512;
  localparam int HALF_BITS = 256;
  localparam int INSTALL_CHECK_DELAY = 32;
  localparam int INSTALL_GUARD = 4;
  localparam int PENDING_LIMIT_MIN = 2000;
  localparam int SET_COLUMN = 4;
  localparam int RECENT_LINES = 8;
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

  // What a run flips: single bits anywhere, a second way given the tag of a valid one
  // (multiple hit), a tag bit just before a back-end redirect or a fence.i, a tag bit of a line
  // whose fill a fence.i cut once a later fill has installed it and fetch delivers from it, or
  // the half-line of one block of a pair whose blocks share a bank
  typedef enum int {
    MODE_FLIP,
    MODE_MULTI,
    MODE_REDIRECT,
    MODE_FENCE_CYCLE,
    MODE_FENCE,
    MODE_PAIR
  } mode_e;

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
  mode_e mode;
  bit sv39_allowed;
  int refilled_min;
  int special_min;

  // Cache contents as the ports show them: lines installed per set since the last fence.i
  fill_t fills[IDS];
  bit fill_busy[IDS];
  bit ar_waiting;
  bit tlb_req_waiting;
  bit tlb_req_dropped;
  bit ar_backlog;
  int ar_fences;
  longint installed_at[pline_t];
  int set_lines[int][pline_t];
  longint set_install_at[int];
  install_check_t checks_due[$];
  int fences;
  priv_e priv;
  logic [3:0] satp_mode;
  bit sv39_seen;
  longint cycle;
  lk_tlb_shadow tlb;

  // Lines whose fills a fence.i cut, each armed by that fence.i until it is flipped. Such a
  // line is flipped once a fill requested after the latest fence.i has installed it and fetch
  // delivers from it, so the reads that follow find the flip.
  bit cut_lines[pline_t];
  bit cut_installed[pline_t];
  int cut_arms;
  int cut_flips;

  // The newest pair whose blocks share a bank
  bit pair_fresh;
  logic [XLEN-1:0] pair_start[2];
  int pair_next;

  // The injection in flight
  inj_state_e state;
  pline_t inj_line;
  int inj_set;
  bit inj_special;
  bit inj_multi;
  pline_t multi_line;
  logic [IC_WAYS-1:0] multi_ways;
  int meet_step;
  bit meet_redirect;
  bit meet_fence;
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
  longint recent_pcs[$];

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
  longint fence_drop_cycle;
  int orphan_events;
  int undone;
  int skipped;
  int placements;
  int failures;
  int special_injections;
  int special_met;
  int special_refilled;
  int pair_block_refilled[2];
  int pair_block;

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
    // A line with a refill in flight was missed, so its old way may be invalid
    foreach (fill_busy[id]) if (fill_busy[id] && fills[id].line == line) return 0;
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
    set_install_at.delete();
    installed_at.delete();
    checks_due.delete();
  endfunction

  // An install writes the arrays a few cycles after its last beat and rewrites the whole tag
  // row of its set as read before, so a flip into that set meanwhile would be lost
  function automatic bit installing(int set);
    return set_install_at.exists(set) && cycle <= set_install_at[set] + INSTALL_GUARD;
  endfunction

  function automatic void install(pline_t line, logic [LINE_BITS-1:0] data);
    for (int index = 0; index < candidates(); index++) begin
      set_lines[candidate_set(line, index)][line] = 1;
      set_install_at[candidate_set(line, index)]  = cycle;
    end
    installed_at[line] = cycle;
    checks_due.push_back('{line: line, due: cycle + longint'(INSTALL_CHECK_DELAY), data: data});
    if (cut_lines.exists(line)) cut_installed[line] = 1;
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
  function automatic bit inject(pline_t line, int set, int force_tag);
    logic [IC_WAYS-1:0] ways;
    int half;
    int index;
    if (installing(set)) return 0;
    ways = ways_holding(line, set);
    if (ways == '0) begin
      // Under Sv39 the shadow translation may be stale, so only a bare miss is an error
      if (set == set_of(line) && !sv39_seen)
        fail($sformatf("line %h is cached but no way of set %0d holds its tag", {line, 6'd0}, set));
      return 0;
    end
    inj_set = set;
    inj_multi = 0;
    inj_tag = force_tag >= 0 ? force_tag == 1 : next_random() % 2 == 1;
    half = want_half >= 0 ? want_half : int'(next_random() % 2);
    inj_half = half;
    index = int'(next_random() % (inj_tag ? PLN_W : HALF_BITS));
    inj_index = index;
    inj_ways = ways;
    for (int way = 0; way < IC_WAYS; way++) if (ways[way]) flip(set, way);
    injections++;
    if (inj_tag) tag_injections++;
    else data_injections++;
    return 1;
  endfunction

  // Give the ways of another line M of the set the tag of line L. The tags of L and M must have
  // the same parity, so the tag parity still checks and only the multiple hit is an error.
  function automatic bit inject_multi(pline_t line, int set);
    logic [IC_WAYS-1:0] ways;
    logic [PLN_W-1:0] number;
    int in_set[pline_t];
    number = line[PADDR_W-LINE_OFF_W-1:PAGE_OFF_W-LINE_OFF_W];
    ways   = ways_holding(line, set);
    if (installing(set) || ways == '0 || !set_lines.exists(set)) return 0;
    in_set = set_lines[set];
    foreach (in_set[other]) begin
      logic [IC_WAYS-1:0] other_ways;
      logic [  PLN_W-1:0] other_number;
      if (other == line || !surely_cached(other)) continue;
      other_number = other[PADDR_W-LINE_OFF_W-1:PAGE_OFF_W-LINE_OFF_W];
      other_ways   = ways_holding(other, set);
      if (other_ways == '0 || (other_ways & ways) != '0 || ^other_number != ^number) continue;
      for (int way = 0; way < IC_WAYS; way++) begin
        if (other_ways[way]) begin
          logic [HALF_BITS-1:0] row;
          row = tb_ifu.u_dut.u_icache.u_tb_arrays.tag_read(set % IC_TAG_BANKS, set / 4);
          row[PLN_W*way+:PLN_W] = number;
          tb_ifu.u_dut.u_icache.u_tb_arrays.tag_write(set % IC_TAG_BANKS, set / 4, row);
        end
      end
      inj_set = set;
      inj_multi = 1;
      inj_tag = 1;
      inj_ways = ways;
      multi_line = other;
      multi_ways = other_ways;
      forget_checks(other);
      injections++;
      tag_injections++;
      return 1;
    end
    return 0;
  endfunction

  // Put back a flip that was not read for long, if its ways still hold the line
  function automatic bit undo();
    int set;
    logic [PLN_W-1:0] number;
    set = inj_set;
    number = inj_line[PADDR_W-LINE_OFF_W-1:PAGE_OFF_W-LINE_OFF_W];
    if (inj_multi) begin
      for (int way = 0; way < IC_WAYS; way++) begin
        if (multi_ways[way] && tag_of(set, way) != number) return 0;
      end
      for (int way = 0; way < IC_WAYS; way++) begin
        if (multi_ways[way]) begin
          logic [HALF_BITS-1:0] row;
          row = tb_ifu.u_dut.u_icache.u_tb_arrays.tag_read(set % IC_TAG_BANKS, set / 4);
          row[PLN_W*way+:PLN_W] = multi_line[PADDR_W-LINE_OFF_W-1:PAGE_OFF_W-LINE_OFF_W];
          tb_ifu.u_dut.u_icache.u_tb_arrays.tag_write(set % IC_TAG_BANKS, set / 4, row);
        end
      end
      undone++;
      return 1;
    end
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

  // Physical line of a delivered PC, and its set, which virtual bits 13:6 choose
  function automatic bit locate_pc(logic [63:0] pc, output pline_t line, output int set);
    logic [PADDR_W-1:0] pa;
    set  = int'(pc[LINE_OFF_W+IC_SET_W-1:LINE_OFF_W]);
    line = line_of_pc(pc);
    if (bare()) return 1;
    if (!tlb.translate(pc, pa)) return 0;
    line = pa[PADDR_W-1:LINE_OFF_W];
    return 1;
  endfunction

  // Newest delivered PC of each of the last few lines, newest at the back
  function automatic void remember(longint pc);
    longint keep[$];
    foreach (recent_pcs[index])
    if (recent_pcs[index][63:LINE_OFF_W] != pc[63:LINE_OFF_W]) keep.push_back(recent_pcs[index]);
    keep.push_back(pc);
    if (keep.size() > RECENT_LINES) void'(keep.pop_front());
    recent_pcs = keep;
  endfunction

  // Pick the line of the newest delivered instruction, else the newest line installed
  function automatic bit pick_line(output pline_t line, output int set);
    longint newest;
    want_half = -1;
    if (last_pc_valid && locate_pc(last_pc, line, set) && surely_cached(line)) begin
      want_half = int'(last_pc[5]);
      return 1;
    end
    if (sv39_seen) return 0;
    newest = -1;
    foreach (installed_at[candidate]) begin
      if (installed_at[candidate] > newest && surely_cached(candidate)) begin
        newest = installed_at[candidate];
        line   = candidate;
      end
    end
    set = set_of(line);
    return newest >= 0;
  endfunction

  // Arm the lines of the fills outstanding at a fence.i, which the fence.i drops. Installs from
  // before the fence.i no longer count.
  function automatic void arm_cut();
    cut_installed.delete();
    foreach (fill_busy[id]) begin
      if (fill_busy[id] && !fills[id].bad && !cut_lines.exists(fills[id].line)) begin
        cut_lines[fills[id].line] = 1;
        cut_arms++;
      end
    end
  endfunction

  function automatic void inject_cut();
    pline_t line;
    int set;
    if (!last_pc_valid) return;
    line = line_of_pc(last_pc);
    set  = set_of(line);
    if (!cut_installed.exists(line) || installing(set)) return;
    if (!surely_cached(line) || !inject(line, set, 1)) return;
    cut_lines.delete(line);
    cut_installed.delete(line);
    cut_flips++;
    forget_checks(line);
    inj_line = line;
    inj_cycle = cycle;
    inj_special = 1;
    redirect_since = 0;
    state = INJ_WAIT;
    special_injections++;
  endfunction

  task automatic reset_state();
    forget_all();
    foreach (fill_busy[id]) fill_busy[id] = 0;
    ar_waiting = 0;
    tlb_req_waiting = 0;
    tlb_req_dropped = 0;
    ar_backlog = 0;
    fences = 0;
    priv = PRIV_M;
    satp_mode = 4'd0;
    sv39_seen = 0;
    state = INJ_IDLE;
    orphans = 0;
    fence_drop_cycle = -2;
    last_pc_valid = 0;
    recent_pcs.delete();
    pair_fresh = 0;
    meet_step = 0;
    meet_redirect = 0;
    meet_fence = 0;
    inj_special = 0;
    cut_lines.delete();
    cut_installed.delete();
    tlb.clear();
    next_inject = cycle + longint'(every);
  endtask

  initial begin
    int seed;
    string mode_name;
    every = 0;
    seed = 1;
    mode_name = "flip";
    refilled_min = 5;
    tlb = new();
    void'($value$plusargs("PARITY_EVERY=%d", every));
    void'($value$plusargs("PARITY_SEED=%d", seed));
    void'($value$plusargs("PARITY_MODE=%s", mode_name));
    void'($value$plusargs("PARITY_MIN=%d", refilled_min));
    case (mode_name)
      "flip": mode = MODE_FLIP;
      "multi": mode = MODE_MULTI;
      "redirect": mode = MODE_REDIRECT;
      "fence_cycle": mode = MODE_FENCE_CYCLE;
      "fence": mode = MODE_FENCE;
      "pair": mode = MODE_PAIR;
      default: $fatal(1, "lk_parity_inject: unknown +PARITY_MODE=%s", mode_name);
    endcase
    sv39_allowed = $test$plusargs("PARITY_SV39");
    special_min  = mode != MODE_FLIP || sv39_allowed ? 1 : 0;
    if (mode == MODE_FENCE) special_min = refilled_min;
    void'($value$plusargs("PARITY_SPECIAL_MIN=%d", special_min));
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
    special_injections = 0;
    special_met = 0;
    special_refilled = 0;
    cut_arms = 0;
    cut_flips = 0;
    pair_block_refilled = '{0, 0};
    pair_block = 0;
    pair_next = 0;
    reset_state();
  end

  // Port traffic of the cycle that just ended
  always @(posedge ports.clk) begin
    cycle++;
    if (!ports.rst_n) begin
      reset_state();
    end else begin
      bit fence_now;
      fence_now = ports.redirect_valid && ports.redirect.kind == RD_FENCE_I;

      if (mode == MODE_FENCE && enabled && fence_now) arm_cut();

      // Parity events, ahead of a refill they start in the same cycle
      if (meet_step > 0) meet_step++;
      if (ports.events.parity) begin
        events++;
        if (state == INJ_WAIT) begin
          state = INJ_DETECTED;
          redirect_since = 0;
          // Flipped at step 1, read by the check in the redirect cycle (step 3), event at step 4
          if (inj_special && (mode == MODE_REDIRECT || mode == MODE_FENCE_CYCLE)) begin
            if (meet_step == 4 && meet_redirect) special_met++;
            else inj_special = 0;
          end else if (inj_special) special_met++;
        end else if (orphans > 0) begin
          orphans--;
          orphan_events++;
        end else if (cycle == fence_drop_cycle + 1) begin
          fence_drop_cycle = -2;
          orphan_events++;
        end else fail("parity event with no flipped bit in a valid way");
      end

      // Refills
      if (ports.rvalid && ports.rready) begin
        int id;
        id = int'(ports.r.id);
        if (fill_busy[id]) begin
          fills[id].data[128*fills[id].beat+:128] = ports.r.data;
          fills[id].beat++;
          if (ports.r.resp != 2'b00) fills[id].bad = 1;
          if (ports.r.last) begin
            if (!fills[id].bad && fills[id].fences == fences && !fence_now) begin
              install(fills[id].line, fills[id].data);
            end
            fill_busy[id] = 0;
          end
        end
      end
      // A fill belongs to the fence.i epoch of its AR. ARs that queue up behind one that was
      // raised before a fence.i may come from misses taken before it, in any order, so they
      // count as older until the AR channel goes idle.
      if (!ports.arvalid) ar_backlog = 0;
      if (ports.arvalid && !ar_waiting) ar_fences = ar_backlog ? fences - 1 : fences;
      ar_waiting = ports.arvalid && !ports.arready;
      if (ports.arvalid && ports.arready) begin
        pline_t line;
        line = ports.ar.addr[PADDR_W-1:LINE_OFF_W];
        fills[int'(ports.ar.id)] = '{line: line, fences: ar_fences, bad: 0, beat: 0, data: '0};
        fill_busy[int'(ports.ar.id)] = 1;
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
          if (inj_special) begin
            special_refilled++;
            if (mode == MODE_PAIR) pair_block_refilled[pair_block]++;
          end
          state = INJ_IDLE;
        end
      end

      // Delivered instructions read after a back-end redirect that followed the flip, or the
      // event. A data flip is found only by a read of its own half-line.
      for (int lane = 0; lane < DEC_WIDTH; lane++) begin
        pline_t line;
        int set;
        if (ports.uop_valid[lane] && !ports.uop[lane].exc.valid && !ports.redirect_valid) begin
          last_pc = ports.uop[lane].pc;
          last_pc_valid = 1;
          remember(last_pc);
          if (state != INJ_IDLE && redirect_since && locate_pc(
                  ports.uop[lane].pc, line, set
              ) && line == inj_line && set == inj_set && (inj_tag || state == INJ_DETECTED || int'(
                                                          ports.uop[lane].pc[5]) == inj_half)) begin
            delivered_after++;
            fail($sformatf(
                 "pc %h delivered from line %h injected at cycle %0d, %s",
                 ports.uop[lane].pc,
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
      if (ports.redirect_valid) begin
        priv = ports.redirect.priv;
        redirect_since = 1;
        if (meet_step == 3) meet_redirect = fence_now == (mode == MODE_FENCE_CYCLE);
        if (fence_now) begin
          fences++;
          ar_backlog = ports.arvalid;
          set_lines.delete();
          orphans = 0;
          // A flip read in the fence.i cycle still owes its event in the next cycle
          if (state == INJ_WAIT && meet_step == 3 && meet_redirect) meet_fence = 1;
          else if (state != INJ_IDLE) begin
            // A read checked in the fence.i cycle still pulses the event in the next one
            if (state == INJ_WAIT) fence_drop_cycle = cycle;
            dropped_fence++;
            state = INJ_IDLE;
          end
        end
      end
      if (meet_fence && meet_step == 4) begin
        meet_fence = 0;
        if (state == INJ_WAIT) begin
          dropped_fence++;
          state = INJ_IDLE;
        end
      end
      if (ports.redirect_valid && ports.redirect.kind == RD_SFENCE) tlb.clear();
      if (ports.csr_valid && ports.csr.addr == CSR_SATP) begin
        satp_mode = ports.csr.data[63:60];
        if (satp_mode == 4'd8) sv39_seen = 1;
        tlb.satp(ports.csr.data);
      end
      if (ports.tlb_resp_valid && !(ports.redirect_valid && ports.redirect.kind == RD_SFENCE))
        tlb.response(ports.tlb_resp);
      // A request raised with an sfence.vma, or waiting through one, is dropped too
      if (ports.tlb_req_valid && !tlb_req_waiting) tlb_req_dropped = 0;
      if (ports.tlb_req_valid && ports.redirect_valid && ports.redirect.kind == RD_SFENCE)
        tlb_req_dropped = 1;
      if (ports.tlb_req_valid && ports.tlb_req_ready) tlb.request(ports.tlb_req, tlb_req_dropped);
      tlb_req_waiting = ports.tlb_req_valid && !ports.tlb_req_ready;

      // Pairs whose two blocks start in one bank, from different lines
      pair_fresh = 0;
      if (i_p2_pred[0].valid && i_p2_pred[1].valid && bare() &&
          i_p2_pred[0].start[7:5] == i_p2_pred[1].start[7:5] &&
          i_p2_pred[0].start[PC_W-1:LINE_OFF_W] != i_p2_pred[1].start[PC_W-1:LINE_OFF_W]) begin
        pair_fresh = 1;
        pair_start[0] = XLEN'(i_p2_pred[0].start);
        pair_start[1] = XLEN'(i_p2_pred[1].start);
      end

    end
  end

  // Array reads and flips happen between edges, away from the macros' own accesses
  always @(negedge ports.clk) begin
    if (ports.rst_n) begin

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

      if (mode == MODE_FENCE) begin
        if (enabled && cut_installed.size() != 0 && state == INJ_IDLE && orphans == 0 && bare())
          inject_cut();
      end else if (enabled && state == INJ_IDLE && orphans == 0 && cycle >= next_inject &&
                   (!sv39_seen || sv39_allowed)) begin
        try_inject();
      end
    end
  end

  // One injection of the run's mode. The meeting modes wait for their cycle without a skip.
  function automatic void try_inject();
    pline_t line;
    int set;
    bit done;
    rd_kind_e kind;
    done = 0;
    inj_special = 0;
    case (mode)
      MODE_REDIRECT, MODE_FENCE_CYCLE: begin
        if (!tb_ifu.u_be.redirect_next(kind) || (kind == RD_FENCE_I) != (mode == MODE_FENCE_CYCLE))
          return;
        if (pick_line(line, set) && inject(line, set, 1)) begin
          done = 1;
          inj_special = 1;
          meet_step = 1;
          meet_redirect = 0;
          meet_fence = 0;
        end
      end
      MODE_PAIR: begin
        if (!pair_fresh) return;
        pair_block = pair_next;
        line = line_of_pc(pair_start[pair_block]);
        set = set_of(line);
        want_half = int'(pair_start[pair_block][5]);
        if (surely_cached(line) && inject(line, set, 0)) begin
          done = 1;
          inj_special = 1;
          pair_next = 1 - pair_next;
        end
        pair_fresh = 0;
      end
      // The newest delivered line alone falls into the same few sets when the loop period
      // divides the injection period, and those may hold no line of the same tag parity, so
      // every recently delivered line is tried, newest first.
      MODE_MULTI: begin
        for (int index = recent_pcs.size() - 1; index >= 0 && !done && bare(); index--) begin
          if (!locate_pc(recent_pcs[index], line, set) || !surely_cached(line)) continue;
          if (inject_multi(line, set)) begin
            done = 1;
            inj_special = 1;
          end
        end
      end
      default: begin
        if (pick_line(line, set) && inject(line, set, -1)) begin
          done = 1;
          inj_special = !bare();
        end
      end
    endcase
    if (done) begin
      forget_checks(line);
      inj_line = line;
      inj_cycle = cycle;
      redirect_since = 0;
      state = INJ_WAIT;
      if (inj_special) special_injections++;
    end else begin
      skipped++;
    end
    next_inject = cycle + longint'(every);
  endfunction

  final begin
    $display(
        "tb_ifu: PARITY %0d flips (%0d data, %0d tag), %0d events, %0d refills after an event, %0d dropped by fence.i, %0d not read for long (%0d put back, %0d events later), %0d skipped, %0d installs found in the arrays",
        injections, data_injections, tag_injections, events, refilled, dropped_fence,
        dropped_unfetched, undone, orphan_events, skipped, placements);
    if (placements == 0) fail("no installed line was looked up in the arrays");
    if (enabled && refilled < refilled_min)
      fail($sformatf("only %0d flips were detected and refilled", refilled));
    if (enabled && (mode != MODE_FLIP || sv39_allowed)) begin
      string positions;
      positions = mode == MODE_PAIR ? $sformatf(
          " (%0d in block 0 and %0d in block 1 of a pair)",
          pair_block_refilled[0],
          pair_block_refilled[1]
      ) : "";
      $display(
          "tb_ifu: PARITY %s%s: %0d flips of the kind, %0d met their case, %0d of those refilled%s",
          mode.name(), sv39_allowed ? " under Sv39" : "", special_injections, special_met,
          special_refilled, positions);
      if (mode == MODE_FENCE)
        $display(
            "tb_ifu: PARITY FENCE %0d lines armed by a fence.i that cut their fill, %0d of them flipped after a later fill and fetch, %0d still armed",
            cut_arms,
            cut_flips,
            cut_lines.size()
        );
      if (mode == MODE_PAIR && (pair_block_refilled[0] == 0 || pair_block_refilled[1] == 0))
        fail("no pair had its error in each of its two blocks detected and refilled");
      if (special_refilled < special_min)
        fail($sformatf(
             "%0d %s flips met their case and were refilled, fewer than %0d",
             special_refilled,
             mode.name(),
             special_min
             ));
    end
  end

endmodule
