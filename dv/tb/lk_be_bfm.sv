// Back-end model: checks delivered micro-ops against the golden trace, resolves from it,
// retires, injects interrupts and checks the recovered history against the committed path

module lk_be_bfm
  import lk_pkg::*;
  import lk_tb_pkg::*;
#(
    parameter longint unsigned MEM_BASE = 64'h8000_0000,
    parameter int MEM_BYTES = 32'h0040_0000
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  uop_t         [DEC_WIDTH-1:0] i_uop,
    input  logic         [DEC_WIDTH-1:0] i_uop_valid,
    output logic                         o_uop_ready,
    output logic                         o_redirect_valid,
    output be_redirect_t                 o_redirect,
    output logic                         o_retire_valid,
    output ftq_idx_t                     o_retire_ftq,
    output logic                         o_csr_valid,
    output csr_write_t                   o_csr,
    input  events_t                      i_events,
    input  logic                         i_refill_last,
    input  logic                         i_refill_last_taken,
    input  logic                         i_refill_outstanding,
    // The predictor held by a full FTQ (u_ftq.o_stall)
    input  logic                         i_ftq_full,
    input  pred_block_t                  i_p2_pred,
    input  ras_top_t                     i_ras_top,
    input  logic                         i_meet_ok,
    // Observation points that time the aimed redirects
    input  p0_lookup_t                   i_p2,
    input  p2_correct_t                  i_correct,
    input  redirect_t                    i_win_redirect
);

  localparam int WORDS = MEM_BYTES / 4;
  localparam int HANDLER_MAX = 64;
  localparam int SYNC_WAIT_MAX = 64;
  localparam int AIM_STARTS = 16;
  localparam logic [63:0] DEFAULT_HANDLER = 64'h8007_0000;
  localparam logic [31:0] DEFAULT_HANDLER_WORDS[4] = '{
      32'h0000_0013,
      32'h0013_0001,
      32'h0001_0000,
      32'h3020_0073
  };

  typedef enum int {
    SRC_NONE,
    SRC_PENDING,
    SRC_IRQ,
    SRC_BOOT,
    SRC_EARLY,
    SRC_DECOY,
    SRC_BAD,
    SRC_FAULT_TRAP
  } rd_source_e;

  typedef struct {
    expect_t  e;
    ftq_idx_t ftq;
    slot_t    slot;
    longint   accepted;
    action_e  act;
    bit       window;
    bit       dispatch_window;
  } rob_t;

  typedef struct {
    bit           valid;
    longint       due;
    longint       csr_due;
    bit           csr_sent;
    bit           held;
    action_e      act;
    be_redirect_t rd;
    expect_t      e;
    bit           window;
    bit           dispatch_window;
    bit           fall_unseen;
  } pending_t;

  // Settings
  string prog_name;
  string trace_path;
  string image_path;
  int stall_pct;
  int resolve;
  int irq_every;
  bit irq_progress;
  int watchdog;
  longint max_cycles;
  int warmup;
  int seed;
  int fence_hold;
  int fence_hold_left;
  bit sync_rlast;
  bit boot_redirect;
  bit reset_decoy;
  logic [63:0] boot_pc;
  logic [63:0] handler_addr;
  bit handler_installed;
  logic [63:0] fault_pc;
  int fault_cause;
  bit fault_upper;
  bit fault_mode;
  int fault_quiet;
  bit require_fence_full;
  bit require_fence_fill;
  bit require_rlast;
  bit reset_csr_valid;
  csr_write_t reset_csr;
  logic [11:0] reset_csr_addr;
  logic [XLEN-1:0] reset_csr_data;
  bit expect_pred_off;
  int retire_hold;
  int retire_hold_every;
  bit sfence_rs1_known;
  bit sfence_rs2_known;
  logic [XLEN-1:0] sfence_rs1;
  logic [XLEN-1:0] sfence_rs2;
  bit loop_window_known;
  logic [63:0] loop_window_pc;
  logic [63:0] loop_exit_pc[$];
  bit require_loop_exits;
  logic [63:0] fectl_pc[$];
  logic [63:0] fectl_value[$];
  longint fectl_writes;
  bit dispatch_window_known;
  logic [63:0] dispatch_window_pc;
  int dispatch_window_at;
  logic [63:0] dispatch_pc[$];
  int dispatch_min;
  int follow_every;
  int follow_gap;
  logic [63:0] irq_at_pc[$];
  bit irq_at_once;
  int irq_at_index;
  longint irq_at_count;
  int aim_gap;
  int decoy_every;
  int after_internal;
  int at_wrong_target;
  bit fence_lead;
  int bad_every;
  int bad_walk_at;
  logic [63:0] bad_target;
  int fault_trap_gap;
  int require_fault_traps;

  // Golden stream and back-end state
  lk_golden_trace trace;
  lk_commit_model model;
  lk_commit_model snap;
  // Whole-state views of the RTL testbench, absent at gate level
  lk_recover_check recover;
  logic [31:0] mem[WORDS];
  expect_t exp_q[$];
  int next_index;
  rob_t rob[$];
  pending_t pend;
  bit squash;
  bit in_handler;
  longint irq_next;
  logic [31:0] rng;

  // Retire naming
  bit last_ret_valid;
  ftq_idx_t last_ret_ftq;
  bit cand_valid;
  ftq_idx_t cand_ftq;
  bit named_valid;
  ftq_idx_t named_ftq;
  bit last_exec_valid;
  rob_t last_exec;

  // Registered outputs
  logic ready_q;
  logic rd_arm_q;
  logic irq_q;
  logic boot_q;
  be_redirect_t rd_q;
  rd_source_e rd_src_q;
  int rd_wait_q;
  logic retire_valid_q;
  ftq_idx_t retire_ftq_q;
  logic csr_valid_q;
  csr_write_t csr_q;

  // Hand-offs to the memory and L2 TLB models, drained by the testbench top
  string patch_out[$];
  logic [63:0] satp_out[$];

  // Checks and figures
  longint cycle;
  longint last_accept;
  longint matched;
  longint handler_matched;
  longint retired_trace;
  longint retired_at_irq;
  longint wrong_path;
  longint redirects;
  longint irqs;
  longint irqs_after;
  longint hist_checks;
  bit hist_armed;
  bit hist_after_reset;
  be_redirect_t hist_rd;
  longint hist_rd_cycle;
  logic [63:0] hist_start;
  longint rate_start_cycle;
  longint rate_end_cycle;
  longint rate_start_matched;
  // Rate runs start measuring at the first instruction of the kernel's marker
  bit rate_marker_on;
  string rate_marker_text;
  logic [63:0] rate_marker;
  longint rate_min;
  bit lat_armed;
  bit lat_clean;
  longint lat_start;
  longint lat_worst;
  longint lat_clean_count;
  longint lat_miss_count;
  longint fence_full_count;
  longint fence_full_fill_count;
  longint rlast_redirect_count;
  longint sfence_widened;
  longint pred_off_checked;
  bit loop_window_open;
  longint loop_exits_seen;
  longint loop_exits_mispredicted;
  longint loop_trips_mispredicted;
  longint loop_seen_at[logic [63:0]];
  longint loop_missed_at[logic [63:0]];
  bit dispatch_window_open;
  int dispatch_window_passes;
  longint dispatch_seen;
  longint dispatch_mispredicted;
  longint branch_redirects;
  longint follow_at;
  longint follows;
  // Redirects at control transfers to their own fall-through that pred_next left unseen
  longint self_fall_jal;
  longint self_fall_jalr;
  longint self_fall_cond;
  int self_fall_min;

  // Redirects sent ahead of their time: aimed at a pair in P2, after an internal redirect, and
  // a younger wrong-path one just before an older branch's redirect
  pc_t aim_start[AIM_STARTS];
  logic [AIM_STARTS-1:0] aim_start_valid;
  int aim_slot;
  longint aim_next;
  logic aim_q;
  logic aim_hit;
  logic aim_fire;
  logic early_q;
  bit early_pending;
  bit early_irq;
  longint aims;
  longint early_matched;
  longint earlies;
  longint internal_wins;
  longint decoys;
  longint decoy_branches;
  // A bundle at the IFU's output with a wrong direct target, first shown this cycle
  logic wrong_q;
  logic wrong_fire;
  bit bundle_held;
  uop_t held_first;
  longint wrong_shown;
  longint wrong_aims;
  bit wrong_valid;
  ftq_idx_t wrong_ftq;
  slot_t wrong_slot;
  logic [63:0] wrong_pc;

  // Bad restarts: an interrupt or a redirect in the reset walk to a target that is not
  // canonical, then a trap at its fault micro-op back to where the program stopped
  bit bad_wait;
  bit bad_fault_taken;
  bit bad_entry_known;
  logic [FTQ_ENTRY_W-1:0] bad_entry;
  logic [63:0] bad_pc;
  logic [63:0] resume_pc;
  priv_e resume_priv;
  ftq_idx_t fault_ftq;
  longint bad_next;
  longint bad_sent_cycle;
  longint fault_trap_at;
  bit hist_fault_trap;
  longint bad_restarts;
  longint fault_uops;
  longint fault_traps;
  longint bad_restart_checks;
  longint fault_trap_checks;
  bit fault_seen;
  longint fault_cycle;
  bit done;

  // With +RESET_TRAFFIC, in every reset after the first, the bundle ready and a write of every
  // fectl bit are offered from R, the first cycle with i_rst_n low, through E, the first with it
  // high again, and a redirect off the trace and a retire of no block from R+1 to E. The IFU
  // works as usual in R, so it may take the write there, but the reset that follows must drop
  // it. Each of these would break the golden path or the fectl reset value if the IFU kept it.
  // With +RESET_STRAY_R a redirect and a retire are offered in R as well. The IFU takes inputs
  // as usual there, so they keep to the port rules: an interrupt at the oldest instruction held,
  // or after the youngest retired one, to a target off the trace in U-mode, and the last retire
  // named once more. The reset must then drop both.
  bit reset_traffic = 1'b0;
  bit stray_r = 1'b0;
  bit booted = 1'b0;
  logic rst_n_q = 1'b0;
  logic offer_ready;
  logic offer_stray;
  logic offer_first;
  be_redirect_t offer_redirect;
  ftq_idx_t offer_retire;
  csr_write_t offer_csr;
  int offers = 0;
  logic first_redirect_ok;
  logic first_retire_ok;
  be_redirect_t first_redirect;
  ftq_idx_t first_retire;

  assign offer_ready = reset_traffic && booted && (!i_rst_n || !rst_n_q);
  assign offer_stray = reset_traffic && booted && !rst_n_q;
  assign offer_first = reset_traffic && booted && stray_r && !i_rst_n && rst_n_q;

  // Taken between edges while i_rst_n is high, so in R the offer names what the back end knew
  // in R-1. The image is reloaded in R, which clears that.
  always @(negedge i_clk)
    if (i_rst_n) begin
      first_redirect = '0;
      first_redirect.kind = RD_TRAP;
      first_redirect.ftq = rob.size() != 0 ? rob[0].ftq : last_exec.ftq;
      first_redirect.slot = rob.size() != 0 ? rob[0].slot : last_exec.slot;
      first_redirect.after = rob.size() == 0;
      first_redirect.target = trace.pc.size() != 0 ? trace.pc[0] + 64'h200 : 64'h200;
      first_redirect.priv = PRIV_U;
      first_redirect_ok = rob.size() != 0 || last_exec_valid;
      first_retire = named_ftq;
      first_retire_ok = named_valid;
    end

  always @(posedge i_clk) begin
    be_redirect_t rd;
    ftq_idx_t idx;
    if (offer_stray) offers++;
    rd = '0;
    rd.kind = RD_TRAP;
    rd.ftq.entry = FTQ_ENTRY_W'(offers);
    rd.target = trace.pc.size() != 0 ? trace.pc[0] + 64'h100 + 64'(4 * offers) : 64'h100;
    rd.priv = PRIV_U;
    idx = '0;
    idx.entry = FTQ_ENTRY_W'(offers + FTQ_ENTRIES / 2);
    offer_redirect <= rd;
    offer_retire   <= idx;
    offer_csr      <= '{addr: CSR_FECTL, data: XLEN'(4'hf)};
    booted         <= booted || (i_rst_n && rst_n_q);
    rst_n_q        <= i_rst_n;
  end

  assign o_uop_ready = offer_ready || ready_q;
  assign o_redirect_valid = offer_stray || (offer_first && first_redirect_ok) || irq_q || boot_q ||
      early_q || aim_fire || wrong_fire ||
      (rd_arm_q && (!sync_rlast || !i_refill_outstanding || i_refill_last ||
                    rd_wait_q >= SYNC_WAIT_MAX));
  assign o_redirect = offer_stray ? offer_redirect :
      offer_first && first_redirect_ok ? first_redirect : rd_q;
  assign o_retire_valid = offer_stray || (offer_first && first_retire_ok) || retire_valid_q;
  assign o_retire_ftq = offer_stray ? offer_retire :
      offer_first && first_retire_ok ? first_retire : retire_ftq_q;
  assign o_csr_valid = offer_ready || csr_valid_q;
  assign o_csr = offer_ready ? offer_csr : csr_q;

  // A pair with a second block enters P2 whose first block misselected before. P2 drops its
  // pair when the redirect arrives, so the pair is sampled at the falling edge.
  always_comb begin
    aim_hit = 1'b0;
    for (int i = 0; i < AIM_STARTS; i++) begin
      if (aim_start_valid[i] && i_p2.valid && i_p2.blk_valid[1] && i_p2.start[0] == aim_start[i])
        aim_hit = 1'b1;
    end
  end

  // A bundle with a wrong direct target that was not waiting at the output in the cycle before
  function automatic bit wrong_bundle();
    pc_t target;
    return bundle_fresh(i_uop_valid, i_uop, bundle_held, held_first) &&
        wrong_lane(i_uop_valid, i_uop, target) >= 0;
  endfunction

  function automatic logic [31:0] next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic logic [15:0] read_half(logic [63:0] addr);
    logic [63:0] offset;
    offset = addr - MEM_BASE;
    if (addr < MEM_BASE || offset >= 64'(MEM_BYTES)) return '0;
    return offset[1] ? mem[int'(offset>>2)][31:16] : mem[int'(offset>>2)][15:0];
  endfunction

  task automatic write_word(logic [63:0] addr, logic [31:0] data);
    mem[int'((addr-MEM_BASE)>>2)] = data;
  endtask

  // P lines touch our copy too, so handler reads stay exact
  task automatic patch_copy(string line);
    logic [63:0] addr;
    string bytes;
    int value;
    logic [63:0] offset;
    void'($sscanf(line, "P %h %s", addr, bytes));
    for (int i = 0; i < bytes.len() / 2; i++) begin
      void'($sscanf(bytes.substr(2 * i, 2 * i + 1), "%h", value));
      offset = addr + 64'(i) - MEM_BASE;
      mem[int'(offset>>2)][8*offset[1:0]+:8] = 8'(value);
    end
  endtask

  task automatic fail(string message);
    $display("tb_ifu: FAIL %s seed %0d cycle %0d: %s", prog_name, seed, cycle, message);
    $fatal(1, "tb_ifu: %s", message);
  endtask

  function automatic string describe(expect_t e);
    if (e.handler) return $sformatf("handler pc %h enc %h", e.pc, e.enc);
    return $sformatf(
        "trace line %0d pc %h enc %h %s",
        trace.line_of[e.index],
        e.pc,
        e.rvc ? {16'h0, e.enc[15:0]} : e.enc,
        priv_name(
            e.priv
        )
    );
  endfunction

  function automatic bit peek(output expect_t e);
    if (exp_q.size() == 0 && next_index < trace.size()) begin
      exp_q.push_back(trace.get(next_index));
      next_index++;
    end
    if (exp_q.size() == 0) return 0;
    e = exp_q[0];
    return 1;
  endfunction

  initial begin
    string error;
    string text;
    trace = new();
    model = new();
    snap = new();
    prog_name = "?";
    stall_pct = 0;
    resolve = 14;
    irq_every = 0;
    watchdog = 4000;
    max_cycles = 2_000_000;
    warmup = 2000;
    seed = 1;
    fence_hold = 0;
    fence_hold_left = -1;
    sync_rlast = 0;
    boot_redirect = 0;
    reset_decoy = 0;
    boot_pc = BOOT_PC_DEFAULT;
    fault_mode = 0;
    fault_cause = 1;
    fault_upper = 1;
    fault_quiet = 200;
    void'($value$plusargs("PROG=%s", prog_name));
    void'($value$plusargs("STALL=%d", stall_pct));
    void'($value$plusargs("RESOLVE=%d", resolve));
    void'($value$plusargs("IRQ_EVERY=%d", irq_every));
    irq_progress = $test$plusargs("IRQ_PROGRESS");
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("WARMUP=%d", warmup));
    rate_marker_on = $value$plusargs("RATE_MARKER=%s", rate_marker_text);
    rate_marker = rate_marker_on ? rate_marker_text.atohex() : '0;
    rate_min = 0;
    void'($value$plusargs("RATE_MIN=%d", rate_min));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("FENCE_HOLD=%d", fence_hold));
    void'($value$plusargs("FENCE_HOLD_COUNT=%d", fence_hold_left));
    void'($value$plusargs("BOOT_PC=%h", boot_pc));
    void'($value$plusargs("FAULT_CAUSE=%d", fault_cause));
    void'($value$plusargs("FAULT_UPPER=%d", fault_upper));
    void'($value$plusargs("FAULT_QUIET=%d", fault_quiet));
    fault_mode = $value$plusargs("FAULT_PC=%h", fault_pc);
    sync_rlast = $test$plusargs("SYNC_RLAST");
    boot_redirect = $test$plusargs("BOOT_REDIRECT");
    reset_decoy = $test$plusargs("RESET_DECOY");
    require_fence_full = $test$plusargs("REQUIRE_FENCE_FULL");
    require_fence_fill = $test$plusargs("REQUIRE_FENCE_FILL");
    require_rlast = $test$plusargs("REQUIRE_RLAST_REDIRECT");
    // Read into plain variables: Verilator cannot write a plusarg into a struct field that
    // straddles its words
    reset_csr_addr = '0;
    reset_csr_data = '0;
    reset_csr_valid = $value$plusargs("RESET_CSR_ADDR=%h", reset_csr_addr);
    void'($value$plusargs("RESET_CSR_DATA=%h", reset_csr_data));
    reset_csr.addr = reset_csr_addr;
    reset_csr.data = reset_csr_data;
    expect_pred_off = $test$plusargs("EXPECT_PRED_OFF");
    reset_traffic = $test$plusargs("RESET_TRAFFIC");
    stray_r = $test$plusargs("RESET_STRAY_R");
    retire_hold = 0;
    retire_hold_every = 0;
    void'($value$plusargs("RETIRE_HOLD=%d", retire_hold));
    void'($value$plusargs("RETIRE_HOLD_EVERY=%d", retire_hold_every));
    // A program whose every sfence.vma register operand holds one known value names it here
    sfence_rs1_known  = $value$plusargs("SFENCE_RS1=%h", sfence_rs1);
    sfence_rs2_known  = $value$plusargs("SFENCE_RS2=%h", sfence_rs2);

    // Measured window of counted loops
    loop_window_known = $value$plusargs("LOOP_WINDOW=%h", loop_window_pc);
    read_loop_exits();
    read_fectl_writes();
    require_loop_exits = $test$plusargs("REQUIRE_LOOP_EXITS");

    // Measured window of an indirect dispatch
    dispatch_window_known = $value$plusargs("DISPATCH_WINDOW=%h", dispatch_window_pc);
    read_hex_list("DISPATCH_PCS", dispatch_pc);
    // The window opens at this pass through the window label
    dispatch_window_at = 1;
    void'($value$plusargs("DISPATCH_WINDOW_AT=%d", dispatch_window_at));
    dispatch_min = 1;
    void'($value$plusargs("DISPATCH_MIN=%d", dispatch_min));

    // An interrupt FOLLOW_GAP cycles after every FOLLOW_EVERY-th branch redirect
    follow_every = 0;
    follow_gap   = 1;
    void'($value$plusargs("FOLLOW_EVERY=%d", follow_every));
    void'($value$plusargs("FOLLOW_GAP=%d", follow_gap));
    if (follow_gap < 1) follow_gap = 1;

    // +IRQ_AT_PC=list: an interrupt at every instance of an instruction at these addresses, or
    // only at the first one with +IRQ_AT_ONCE
    read_hex_list("IRQ_AT_PC", irq_at_pc);
    irq_at_once = $test$plusargs("IRQ_AT_ONCE");
    irq_at_count = 0;

    // +AIM_MISSELECT=N: a redirect at most every N cycles, sent in the cycle a pair enters P2
    // whose first block misselected before. +DECOY_EVERY=N: every N-th branch redirect follows
    // one cycle after a redirect of the youngest wrong-path micro-op. +AFTER_INTERNAL=N: a
    // redirect in the cycle after every N-th align or decode redirect that won.
    aim_gap = 0;
    decoy_every = 0;
    after_internal = 0;
    void'($value$plusargs("AIM_MISSELECT=%d", aim_gap));
    void'($value$plusargs("DECOY_EVERY=%d", decoy_every));
    void'($value$plusargs("AFTER_INTERNAL=%d", after_internal));
    // +AT_WRONG_TARGET=N: a redirect in the cycle every N-th bundle with a wrong direct target
    // first shows, one cycle before decode would raise its own
    at_wrong_target = 0;
    void'($value$plusargs("AT_WRONG_TARGET=%d", at_wrong_target));
    wrong_shown = 0;
    wrong_aims = 0;
    // +FENCE_LEAD: every fence.i redirect follows one cycle after a refetch redirect at the
    // same fence.i, so fetch reads its next line in the fence.i cycle
    fence_lead = $test$plusargs("FENCE_LEAD");
    // +BAD_RESTART_EVERY=N: an interrupt every N cycles whose vector is BAD_TARGET plus a random
    // halfword offset, not canonical. +BAD_RESTART_WALK=N: a redirect to BAD_TARGET in cycle N of
    // the reset walk. Each fault micro-op is named by a trap FAULT_TRAP_GAP cycles after it is
    // accepted, back to the interrupted instruction or the first of the trace.
    bad_every = 0;
    bad_walk_at = 0;
    bad_target = 64'h0000_0080_0000_0000;
    fault_trap_gap = 4;
    require_fault_traps = 0;
    void'($value$plusargs("BAD_RESTART_EVERY=%d", bad_every));
    void'($value$plusargs("BAD_RESTART_WALK=%d", bad_walk_at));
    void'($value$plusargs("BAD_TARGET=%h", bad_target));
    void'($value$plusargs("FAULT_TRAP_GAP=%d", fault_trap_gap));
    void'($value$plusargs("REQUIRE_FAULT_TRAPS=%d", require_fault_traps));
    if (fault_trap_gap < 1) fault_trap_gap = 1;
    // Bit 39 set and bit 38 clear is not canonical in either mode
    if ((bad_every > 0 || bad_walk_at > 0) && bad_target[39:38] != 2'b10) begin
      $display("tb_ifu: FAIL +BAD_TARGET=%h is canonical in one of the modes", bad_target);
      $fatal(1, "+BAD_TARGET=%h is canonical in one of the modes", bad_target);
    end
    if (bad_walk_at < 0 || bad_walk_at > 1024) begin
      $display("tb_ifu: FAIL +BAD_RESTART_WALK=%0d is not within the reset walk", bad_walk_at);
      $fatal(1, "+BAD_RESTART_WALK=%0d is not within the reset walk", bad_walk_at);
    end
    bad_restarts = 0;
    fault_uops = 0;
    fault_traps = 0;
    bad_restart_checks = 0;
    fault_trap_checks = 0;
    // +REQUIRE_SELF_FALL=N: at least N redirects each at a jal, a jalr and a conditional whose
    // target is its own fall-through and whose pred_next was that address
    self_fall_min = 0;
    void'($value$plusargs("REQUIRE_SELF_FALL=%d", self_fall_min));
    aim_start_valid = '0;
    aim_slot = 0;
    aims = 0;
    earlies = 0;
    internal_wins = 0;
    decoys = 0;
    decoy_branches = 0;

    if (resolve < 1) resolve = 1;
    rng = seed == 0 ? 32'h2545_f491 : 32'(seed) ^ 32'h9e37_79b9;

    if (!$value$plusargs("TRACE=%s", trace_path)) begin
      $display("tb_ifu: FAIL no +TRACE");
      $fatal(1, "no +TRACE given");
    end
    if (!trace.load(trace_path, error)) begin
      $display("tb_ifu: FAIL %s", error);
      $fatal(1, "%s", error);
    end
    foreach (mem[i]) mem[i] = '0;
    if ($value$plusargs("IMAGE=%s", image_path)) $readmemh(image_path, mem);

    // Interrupt handler: the kernel's own when named, else a straight-line one of ours
    handler_installed = 0;
    if (!$value$plusargs("IRQ_HANDLER=%h", handler_addr)) begin
      handler_addr = DEFAULT_HANDLER;
      if (irq_every > 0 || follow_every > 0 || aim_gap > 0 || after_internal > 0 ||
          at_wrong_target > 0 ||
          irq_at_pc.size() != 0) begin
        foreach (DEFAULT_HANDLER_WORDS[i])
        write_word(handler_addr + 64'(4 * i), DEFAULT_HANDLER_WORDS[i]);
        handler_installed = 1;
      end
    end
    text = $sformatf(
        "tb_ifu: %s trace %0d instructions, STALL %0d RESOLVE %0d IRQ_EVERY %0d",
        prog_name,
        trace.size(),
        stall_pct,
        resolve,
        irq_every
    );
    $display("%s", text);
    matched = 0;
    handler_matched = 0;
    wrong_path = 0;
    redirects = 0;
    irqs = 0;
    irqs_after = 0;
    hist_checks = 0;
    lat_worst = -1;
    lat_clean_count = 0;
    lat_miss_count = 0;
    fence_full_count = 0;
    fence_full_fill_count = 0;
    rlast_redirect_count = 0;
    sfence_widened = 0;
    pred_off_checked = 0;
    loop_window_open = 0;
    loop_exits_seen = 0;
    loop_exits_mispredicted = 0;
    loop_trips_mispredicted = 0;
    dispatch_window_open = 0;
    dispatch_window_passes = 0;
    dispatch_seen = 0;
    dispatch_mispredicted = 0;
    branch_redirects = 0;
    follows = 0;
    fectl_writes = 0;
    done = 0;
  end

  // Comma-separated hex values of one plusarg
  task automatic read_hex_list(string name, ref logic [63:0] values[$]);
    string list;
    string item;
    logic [63:0] value;
    int first;
    if (!$value$plusargs({name, "=%s"}, list)) return;
    first = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        item = list.substr(first, i - 1);
        if (item.len() == 0 || $sscanf(item, "%h", value) != 1) begin
          $display("tb_ifu: FAIL unparsed +%s entry '%s'", name, item);
          $fatal(1, "unparsed +%s entry '%s'", name, item);
        end
        values.push_back(value);
        first = i + 1;
      end
    end
  endtask

  task automatic read_loop_exits();
    read_hex_list("LOOP_EXITS", loop_exit_pc);
    foreach (loop_exit_pc[i]) begin
      loop_seen_at[loop_exit_pc[i]]   = 0;
      loop_missed_at[loop_exit_pc[i]] = 0;
    end
  endtask

  // fectl writes of the back end at marker instructions, which the golden path runs as nops
  task automatic read_fectl_writes();
    read_hex_list("FECTL_PCS", fectl_pc);
    read_hex_list("FECTL_VALUES", fectl_value);
    if (fectl_pc.size() != fectl_value.size()) begin
      $display("tb_ifu: FAIL %0d +FECTL_PCS entries but %0d +FECTL_VALUES entries",
               fectl_pc.size(), fectl_value.size());
      $fatal(1, "+FECTL_PCS and +FECTL_VALUES differ in length");
    end
  endtask

  function automatic int fectl_write_at(logic [63:0] pc);
    foreach (fectl_pc[i]) if (fectl_pc[i] == pc) return i;
    return -1;
  endfunction

  function automatic bit is_loop_exit(logic [63:0] pc);
    foreach (loop_exit_pc[i]) if (loop_exit_pc[i] == pc) return 1;
    return 0;
  endfunction

  function automatic bit is_dispatch(logic [63:0] pc);
    foreach (dispatch_pc[i]) if (dispatch_pc[i] == pc) return 1;
    return 0;
  endfunction

  // Image and handler as at the start, for a reset in mid-traffic after code was patched
  task automatic load_image();
    foreach (mem[i]) mem[i] = '0;
    if (image_path != "") $readmemh(image_path, mem);
    if (handler_installed) begin
      foreach (DEFAULT_HANDLER_WORDS[i])
      write_word(handler_addr + 64'(4 * i), DEFAULT_HANDLER_WORDS[i]);
    end
    patch_out.delete();
  endtask

  // Restart of the golden stream after every reset
  task automatic reset_state();
    exp_q.delete();
    rob.delete();
    next_index = 0;
    pend.valid = 0;
    squash = 0;
    in_handler = 0;
    model.clear();
    last_ret_valid = 0;
    cand_valid = 0;
    named_valid = 0;
    last_exec_valid = 0;
    cycle = 0;
    last_accept = 0;
    matched = 0;
    rate_start_cycle = -1;
    rate_end_cycle = -1;
    rate_start_matched = 0;
    irq_next = irq_every;
    retired_trace = 0;
    retired_at_irq = -1;
    lat_armed = 0;
    fault_seen = 0;
    loop_window_open = 0;
    loop_exits_seen = 0;
    loop_exits_mispredicted = 0;
    loop_trips_mispredicted = 0;
    foreach (loop_exit_pc[i]) begin
      loop_seen_at[loop_exit_pc[i]]   = 0;
      loop_missed_at[loop_exit_pc[i]] = 0;
    end
    dispatch_window_open = 0;
    dispatch_window_passes = 0;
    dispatch_seen = 0;
    dispatch_mispredicted = 0;
    branch_redirects = 0;
    self_fall_jal = 0;
    self_fall_jalr = 0;
    self_fall_cond = 0;
    follow_at = -1;
    irq_at_index = -1;
    aim_next = 0;
    early_matched = -1;
    wrong_valid = 0;
    early_pending = 0;
    bundle_held = 0;
    bad_wait = 0;
    bad_fault_taken = 0;
    bad_next = bad_every;
    fault_trap_at = -1;
    hist_fault_trap = 0;
    hist_armed = 1;
    hist_after_reset = 1;
    hist_rd_cycle = 0;
    hist_start = boot_pc;
    snap.clear();
    ready_q <= 1'b0;
    rd_arm_q <= 1'b0;
    irq_q <= 1'b0;
    aim_q <= 1'b0;
    early_q <= 1'b0;
    wrong_q <= 1'b0;
    rd_wait_q <= 0;
    retire_valid_q <= 1'b0;
    csr_valid_q <= 1'b0;
    rd_src_q <= SRC_NONE;
    boot_q <= 1'b0;
    rd_q <= '0;
    if (boot_redirect) begin
      be_redirect_t rd;
      rd = '0;
      rd.kind = RD_TRAP;
      rd.ftq.entry = FTQ_ENTRY_W'(FTQ_ENTRIES - 1);
      rd.target = trace.pc[0];
      rd.priv = trace.priv[0];
      rd_q <= rd;
      boot_q <= 1'b1;
      rd_src_q <= SRC_BOOT;
    end else if (reset_decoy && !i_rst_n) begin
      // A redirect off the committed path in every cycle from the second with i_rst_n low
      // through the first with it high. The IFU is in reset then and must boot at i_boot_pc.
      be_redirect_t rd;
      rd = '0;
      rd.kind = RD_TRAP;
      rd.ftq.entry = FTQ_ENTRY_W'(FTQ_ENTRIES - 1);
      rd.target = trace.pc[0] + 64'h100;
      rd.priv = PRIV_U;
      rd_q <= rd;
      boot_q <= 1'b1;
    end
    // A CSR write is taken in the first cycle after reset, and ignored while the IFU is in reset
    if (reset_csr_valid) begin
      csr_q <= reset_csr;
      csr_valid_q <= 1'b1;
    end
  endtask

  function automatic string fault_trap_text();
    if (!hist_fault_trap) return "";
    return $sformatf(
        ", at the fault micro-op of the bad restart of cycle %0d to %h", bad_sent_cycle, bad_pc
    );
  endfunction

  // History, path history and stack as the first block after a redirect must see them
  task automatic check_history();
    string what;
    what = "";
    if (i_p2_pred.start != hist_start[PC_W-1:0])
      what = {what, $sformatf(" start %h expected %h;", i_p2_pred.start, hist_start[PC_W-1:0])};
    if (i_p2_pred.snap.phist != snap.phist)
      what = {what, $sformatf(" phist %h expected %h;", i_p2_pred.snap.phist, snap.phist)};
    if (i_p2_pred.snap.ipath != snap.ipath)
      what = {what, $sformatf(" ipath %h expected %h;", i_p2_pred.snap.ipath, snap.ipath)};
    for (int t = 0; t < TAGE_TABLES; t++) begin
      if (i_p2_pred.snap.fold_idx[t] != snap.fold(TAGE_HIST_LEN[t], FOLD_IDX_W))
        what = {
          what,
          $sformatf(
              " fold_idx[%0d] %h expected %h;",
              t,
              i_p2_pred.snap.fold_idx[t],
              snap.fold(
                  TAGE_HIST_LEN[t], FOLD_IDX_W
              )
          )
        };
      if (i_p2_pred.snap.fold_tag[t] != snap.fold(TAGE_HIST_LEN[t], FOLD_TAG_W))
        what = {
          what,
          $sformatf(
              " fold_tag[%0d] %h expected %h;",
              t,
              i_p2_pred.snap.fold_tag[t],
              snap.fold(
                  TAGE_HIST_LEN[t], FOLD_TAG_W
              )
          )
        };
      if (i_p2_pred.snap.fold_tag2[t] != snap.fold(TAGE_HIST_LEN[t], FOLD_TAG2_W))
        what = {
          what,
          $sformatf(
              " fold_tag2[%0d] %h expected %h;",
              t,
              i_p2_pred.snap.fold_tag2[t],
              snap.fold(
                  TAGE_HIST_LEN[t], FOLD_TAG2_W
              )
          )
        };
    end
    for (int d = 0; d < 3; d++) begin
      if (i_ras_top.top[d] != snap.ras_entry(d))
        what = {
          what, $sformatf(" ras_top[%0d] %h expected %h;", d, i_ras_top.top[d], snap.ras_entry(d))
        };
    end
    hist_checks++;
    hist_armed = 0;
    // The whole state goes into the same message, so one failure shows both
    if (what != "" && recover != null)
      what = {what, " whole state:", recover.unknown, state_diff(recover.seen, snap.state())};
    if (what != "")
      fail($sformatf(
           "first block after the redirect of cycle %0d%s:%s newest history bits %h",
           hist_rd_cycle,
           fault_trap_text(),
           what,
           snap.ghist[31:0]
           ));
    if (recover != null) begin
      what = {recover.unknown, state_diff(recover.seen, snap.state())};
      if (hist_after_reset) recover.reset_checks++;
      else recover.be_checks++;
      if (hist_fault_trap) fault_trap_checks++;
      if (what != "")
        fail($sformatf(
             "state recovered %s (restart %h):%s",
             hist_after_reset ? "after reset" : $sformatf(
                 "after the redirect of cycle %0d (%s ftq %0d.%0d slot %0d%s)",
                 hist_rd_cycle,
                 hist_rd.kind.name(),
                 hist_rd.ftq.entry,
                 hist_rd.ftq.pos,
                 hist_rd.slot,
                 fault_trap_text()
             ),
             hist_start,
             what
             ));
    end
  endtask

  task automatic on_redirect_sent();
    redirects++;
    wrong_valid = 0;
    // The older branch's redirect follows in the next cycle and recovers everything
    if (rd_src_q == SRC_DECOY) begin
      decoys++;
      return;
    end
    if (rd_src_q == SRC_EARLY) begin
      earlies++;
      early_matched = matched;
      if (aim_q) begin
        aims++;
        aim_next = cycle + longint'(aim_gap);
      end
      if (wrong_fire) wrong_aims++;
      if (early_irq) begin
        bit sent;
        be_redirect_t rd;
        try_interrupt(sent, rd);
        if (!sent || rd != rd_q) fail("an early interrupt differs from the one planned");
      end else while (rob.size() != 0) retire_one(rob.pop_front());
      if (!early_pending && !early_irq) begin
        cand_valid = 1;
        cand_ftq   = rd_q.ftq;
      end
    end
    if (rd_src_q == SRC_PENDING || (rd_src_q == SRC_EARLY && early_pending)) begin
      if (pend.act == ACT_BRANCH && pend.window && is_loop_exit(pend.e.pc)) begin
        if (pend.rd.taken) loop_trips_mispredicted++;
        else begin
          loop_exits_mispredicted++;
          loop_missed_at[pend.e.pc]++;
        end
      end
      if (pend.act == ACT_BRANCH && pend.dispatch_window && is_dispatch(pend.e.pc))
        dispatch_mispredicted++;
      if (pend.act == ACT_BRANCH && pend.fall_unseen) begin
        ctrl_t c;
        c = decode_ctrl(pend.e.enc);
        if (c.jal) self_fall_jal++;
        if (c.jalr) self_fall_jalr++;
        if (c.cond) self_fall_cond++;
      end
      if (pend.act == ACT_BRANCH && follow_every > 0 && !in_handler) begin
        branch_redirects++;
        if (branch_redirects % follow_every == 0) follow_at = cycle + follow_gap;
      end
      if (pend.act != ACT_TRAP) begin
        cand_valid = 1;
        cand_ftq   = pend.rd.ftq;
      end
      if (pend.act == ACT_XRET && pend.e.handler) begin
        in_handler = 0;
        if (irq_progress) irq_next = cycle + irq_every;
      end
      if (pend.act inside {ACT_FENCE_I, ACT_SFENCE} && i_ftq_full) begin
        fence_full_count++;
        if (i_refill_outstanding) fence_full_fill_count++;
      end
      pend.valid = 0;
      squash = 0;
    end
    if (rd_src_q == SRC_BAD) begin
      bad_restarts++;
      bad_wait = 1;
      bad_sent_cycle = cycle;
    end
    if (rd_src_q == SRC_FAULT_TRAP) begin
      // No block was written since the bad restart, so the views still hold its recovery
      if (hist_armed && recover != null) check_bad_restart();
      fault_traps++;
      in_handler = 0;
      bad_fault_taken = 0;
      bad_next = cycle + bad_every;
    end
    hist_fault_trap = rd_src_q == SRC_FAULT_TRAP;
    if (i_refill_last_taken) rlast_redirect_count++;
    snap.copy(model);
    hist_armed = 1;
    hist_after_reset = 0;
    hist_rd = rd_q;
    hist_rd_cycle = cycle;
    hist_start = rd_q.target;
    lat_armed = 1;
    lat_clean = 1;
    lat_start = cycle;
  endtask

  // State recovered by a bad restart, compared when the trap at its fault micro-op is sent
  task automatic check_bad_restart();
    string what;
    what = {recover.unknown, state_diff(recover.seen, snap.state())};
    bad_restart_checks++;
    if (what != "")
      fail($sformatf(
           "state recovered after the bad restart of cycle %0d (%s ftq %0d.%0d slot %0d after %0d, target %h), seen in cycle %0d:%s",
           hist_rd_cycle,
           hist_rd.kind.name(),
           hist_rd.ftq.entry,
           hist_rd.ftq.pos,
           hist_rd.slot,
           hist_rd.after,
           hist_rd.target,
           cycle,
           what
           ));
  endtask

  task automatic check_recover_count();
    if (recover == null) return;
    $display(
        "tb_ifu: RECOVER %s whole-state checks: %0d after back-end redirects, %0d after align or decode redirects (%0d restart blocks whose first instruction did not retire), %0d after reset",
        prog_name, recover.be_checks, recover.internal_checks, recover.internal_dropped,
        recover.reset_checks);
    if (recover.be_checks + recover.internal_checks == 0)
      fail("no whole-state comparison was made after a redirect");
  endtask

  task automatic finish_pass();
    string rate;
    string latency;
    if (hist_checks == 0) fail("no history comparison was made");
    check_recover_count();
    if (require_fence_full && fence_full_count == 0)
      fail("no fence.i or sfence.vma met a full FTQ");
    if (require_fence_fill && fence_full_fill_count == 0)
      fail("no fence.i or sfence.vma met a full FTQ and a refill in flight");
    if (require_rlast && rlast_redirect_count == 0)
      fail("no redirect met the last beat of a refill");
    if (expect_pred_off && pred_off_checked == 0)
      fail("no taken conditional branch or indirect jump was delivered to check the predictor off");
    if (!i_meet_ok) fail("a required meeting was not reached (see the MEET line)");
    if (rate_marker_on && rate_marker_text == "missing")
      fail("the rate run was given no marker address (no marker symbol in the ELF)");
    if (rate_marker_on && rate_start_cycle < 0)
      fail($sformatf("the rate marker at %h was never matched", rate_marker));
    if (rate_marker_on && matched - rate_start_matched < rate_min)
      fail($sformatf(
           "%0d instructions matched after the rate marker, fewer than %0d",
           matched - rate_start_matched,
           rate_min
           ));
    if (loop_exit_pc.size() != 0) check_loop_exits();
    if (dispatch_pc.size() != 0) check_dispatch();
    if (fectl_pc.size() != 0 && fectl_writes == 0) fail("no fectl write was made at a marker");
    if (bad_every > 0 || bad_walk_at > 0)
      $display(
          "tb_ifu: COVER %s bad_restarts %0d fault_uops %0d fault_traps %0d bad_restart_checks %0d fault_trap_checks %0d",
          prog_name,
          bad_restarts,
          fault_uops,
          fault_traps,
          bad_restart_checks,
          fault_trap_checks
      );
    if (fault_trap_checks < require_fault_traps)
      fail($sformatf(
           "%0d whole-state checks after a trap at a fault micro-op, fewer than %0d (%0d bad restarts, %0d traps)",
           fault_trap_checks,
           require_fault_traps,
           bad_restarts,
           fault_traps
           ));
    if (self_fall_jal < self_fall_min || self_fall_jalr < self_fall_min ||
        self_fall_cond < self_fall_min)
      fail($sformatf(
           "%0d jal, %0d jalr and %0d conditional redirects at a target equal to the fall-through, fewer than %0d",
           self_fall_jal,
           self_fall_jalr,
           self_fall_cond,
           self_fall_min
           ));
    if (stall_pct != 0) rate = "not measured: STALL is not 0";
    else if (rate_start_cycle < 0 || rate_end_cycle <= rate_start_cycle)
      rate = $sformatf("not measured: fewer than WARMUP=%0d instructions", warmup);
    else
      rate = $sformatf(
          "%0.2f", real'(matched - rate_start_matched) / real'(rate_end_cycle - rate_start_cycle)
      );
    if (rate_marker_on)
      $display(
          "tb_ifu: RATE %s warmup %0d instructions up to the marker at %h, %0d measured after it",
          prog_name, rate_start_matched, rate_marker, matched - rate_start_matched);
    if (lat_clean_count == 0) latency = "not measured: no redirect on a cache and ITLB hit";
    else latency = $sformatf("%0d", lat_worst);
    $display(
        "tb_ifu: PASS %s seed %0d: %0d instructions matched in %0d cycles, %0d redirects, %0d interrupts (%0d after), %0d history checks",
        prog_name, seed, matched, cycle, redirects, irqs, irqs_after, hist_checks);
    $display("tb_ifu: RATE %s fetch_rate %s", prog_name, rate);
    $display("tb_ifu: RATE %s redirect_latency %s (%0d redirects on hits, %0d with a miss)",
             prog_name, latency, lat_clean_count, lat_miss_count);
    $display(
        "tb_ifu: COVER %s wrong_path %0d fence_ftq_full %0d fence_ftq_full_fill %0d rlast_redirect %0d sfence_widened %0d follow_irqs %0d",
        prog_name, wrong_path, fence_full_count, fence_full_fill_count, rlast_redirect_count,
        sfence_widened, follows);
    if (irq_at_pc.size() > 0 || irq_at_once)
      $display("tb_ifu: COVER %s aimed_irqs %0d", prog_name, irq_at_count);
    if (self_fall_min > 0)
      $display(
          "tb_ifu: COVER %s self_fall_redirects jal %0d jalr %0d cond %0d",
          prog_name,
          self_fall_jal,
          self_fall_jalr,
          self_fall_cond
      );
    if (aim_gap > 0 || decoy_every > 0 || after_internal > 0 || fence_lead)
      $display(
          "tb_ifu: COVER %s early_redirects %0d aimed %0d decoys %0d internal_wins %0d",
          prog_name, earlies, aims, decoys, internal_wins);
    if (at_wrong_target > 0)
      $display(
          "tb_ifu: COVER %s wrong_target_shown %0d wrong_target_aims %0d",
          prog_name,
          wrong_shown,
          wrong_aims
      );
    done = 1;
    $finish;
  endtask

  // Loop exits retired after the window label, and redirects that named a loop-exit branch
  task automatic check_loop_exits();
    $display(
        "tb_ifu: LOOP %s window %s: %0d exits seen, %0d exits mispredicted, %0d taken trips mispredicted, %0d exit branches",
        prog_name, loop_window_open ? "open" : "never opened", loop_exits_seen,
        loop_exits_mispredicted, loop_trips_mispredicted, loop_exit_pc.size());
    foreach (loop_exit_pc[i]) begin
      logic [63:0] pc;
      pc = loop_exit_pc[i];
      $display("tb_ifu: LOOP %s exit %h: %0d seen, %0d mispredicted", prog_name, pc,
               loop_seen_at[pc], loop_missed_at[pc]);
    end
    if (require_loop_exits && (!loop_window_known || !loop_window_open || loop_exits_seen == 0))
      fail("no loop exit was seen in the measured window");
    if (loop_exits_mispredicted + loop_trips_mispredicted != 0)
      fail($sformatf(
           "%0d back-end branch redirects named a loop-exit branch in the measured window",
           loop_exits_mispredicted + loop_trips_mispredicted
           ));
  endtask

  // Dispatches retired after the window label, and back-end redirects that named one
  task automatic check_dispatch();
    $display(
        "tb_ifu: DISPATCH %s window %s: %0d dispatches retired, %0d mispredicted, %0d required",
        prog_name, dispatch_window_open ? "open" : "never opened", dispatch_seen,
        dispatch_mispredicted, dispatch_min);
    if (!dispatch_window_known || !dispatch_window_open)
      fail("the dispatch window was never opened");
    if (dispatch_seen < dispatch_min)
      fail($sformatf(
           "%0d dispatches retired in the measured window, fewer than %0d",
           dispatch_seen,
           dispatch_min
           ));
    if (dispatch_mispredicted != 0)
      fail($sformatf(
           "%0d back-end redirects named the dispatch jump in the measured window",
           dispatch_mispredicted
           ));
  endtask

  // With fectl bit 0 set every block falls through. Align still cuts at unpredicted direct
  // jumps, so only conditional branches and indirect jumps are judged.
  task automatic check_pred_off(int lane, expect_t e, uop_t u);
    ctrl_t c;
    logic [63:0] fall;
    c = decode_ctrl(e.enc);
    if (!(c.cond || c.jalr)) return;
    fall = e.pc + 64'(inst_len(e.enc));
    if (u.pred_next != fall)
      fail($sformatf(
           "lane %0d: %s predicted to %h with the predictor off", lane, describe(e), u.pred_next));
    if (e.next_pc != fall) pred_off_checked++;
  endtask

  // A jal, jalr or conditional whose target is its own fall-through
  function automatic bit to_fall_through(expect_t e);
    ctrl_t c;
    logic [63:0] fall;
    c = decode_ctrl(e.enc);
    fall = e.pc + 64'(inst_len(e.enc));
    if (c.cond) return e.pc + c.offset == fall;
    return (c.jal || c.jalr) && e.next_pc == fall;
  endfunction

  // Resolution of one accepted instruction from the stream. A transfer to its own fall-through
  // always redirects, because pred_next cannot show whether it was predicted taken.
  function automatic action_e classify(expect_t e, uop_t u);
    if (e.handler) begin
      if (e.enc == ENC_MRET) return ACT_XRET;
      return u.pred_next != e.next_pc ? ACT_BRANCH : ACT_NONE;
    end
    if (e.last) return ACT_NONE;
    if (is_xret(e.enc)) return ACT_XRET;
    if (is_fence_i(e.enc)) return ACT_FENCE_I;
    if (is_sfence(e.enc)) return ACT_SFENCE;
    if (trace.csr_of.exists(e.index) || fectl_write_at(e.pc) >= 0) return ACT_CSR;
    if (is_env_trap(e.enc) || (!is_ctrl(e.enc) && e.next_pc != e.pc + 64'(inst_len(e.enc))))
      return ACT_TRAP;
    return u.pred_next != e.next_pc || to_fall_through(e) ? ACT_BRANCH : ACT_NONE;
  endfunction

  task automatic accept_lane(int lane, uop_t u);
    expect_t e;
    action_e act;
    be_redirect_t rd;
    rob_t r;
    ctrl_t c;
    logic [15:0] raw_seen;

    if (bad_fault_taken)
      fail($sformatf(
           "lane %0d pc %h delivered after the fault micro-op of the bad restart to %h",
           lane,
           u.pc,
           bad_pc
           ));
    if (bad_wait) begin
      accept_fault(lane, u);
      return;
    end
    if (squash) begin
      wrong_path++;
      if (!u.exc.valid) begin
        wrong_valid = 1;
        wrong_ftq = u.ftq;
        wrong_slot = u.slot;
        wrong_pc = u.pc;
      end
      return;
    end
    if (fault_seen)
      fail($sformatf("lane %0d pc %h delivered after the expected fault", lane, u.pc));
    if (!peek(e))
      fail($sformatf("lane %0d pc %h delivered after the end of the trace", lane, u.pc));

    // Expected fault: the run ends once fetch has stayed quiet after it
    if (fault_mode && !e.handler && e.pc == fault_pc) begin
      if (u.pc != e.pc || !u.exc.valid || u.exc.cause != 5'(fault_cause) || u.exc.upper != fault_upper)
        fail($sformatf(
             "expected fault at %h cause %0d upper %0d, seen pc %h exc valid %0d cause %0d upper %0d",
             fault_pc,
             fault_cause,
             fault_upper,
             u.pc,
             u.exc.valid,
             u.exc.cause,
             u.exc.upper
             ));
      fault_seen  = 1;
      fault_cycle = cycle;
      return;
    end

    raw_seen = u.raw[15:0];
    if (u.pc != e.pc || u.rvc != e.rvc || (e.rvc ? raw_seen != e.enc[15:0] : u.raw != e.enc))
      fail($sformatf(
           "lane %0d: expected %s, seen pc %h raw %h rvc %0d (ftq %0d.%0d slot %0d)",
           lane,
           describe(
               e
           ),
           u.pc,
           u.raw,
           u.rvc,
           u.ftq.entry,
           u.ftq.pos,
           u.slot
           ));
    act = classify(e, u);
    if (expect_pred_off && !e.handler) check_pred_off(lane, e, u);
    if (u.exc.valid && act != ACT_TRAP)
      fail($sformatf(
           "lane %0d: %s delivered with exception cause %0d", lane, describe(e), u.exc.cause));

    void'(exp_q.pop_front());
    if (loop_window_known && !e.handler && e.pc == loop_window_pc) loop_window_open = 1;
    if (dispatch_window_known && !e.handler && e.pc == dispatch_window_pc) begin
      dispatch_window_passes++;
      if (dispatch_window_passes >= dispatch_window_at) dispatch_window_open = 1;
    end
    r.e = e;
    r.ftq = u.ftq;
    r.slot = u.slot;
    r.accepted = cycle;
    r.act = act;
    r.window = loop_window_open;
    r.dispatch_window = dispatch_window_open;
    rob.push_back(r);
    if (e.handler) handler_matched++;
    else begin
      matched++;
      if (rate_start_cycle < 0 && (rate_marker_on ? e.pc == rate_marker : matched == warmup)) begin
        rate_start_cycle   = cycle;
        rate_start_matched = matched;
      end
      rate_end_cycle = cycle;
    end

    if (act != ACT_NONE) begin
      rd = '0;
      rd.ftq = u.ftq;
      rd.slot = u.slot;
      rd.target = e.next_pc;
      rd.priv = e.next_priv;
      case (act)
        ACT_BRANCH: begin
          // A jump is taken even to its fall-through. The trace gives no direction for a
          // conditional whose target is its fall-through, so it goes as not taken, as the
          // commit model counts it.
          c = decode_ctrl(e.enc);
          rd.kind = RD_BRANCH;
          rd.taken = c.jal || c.jalr || e.next_pc != e.pc + 64'(inst_len(e.enc));
        end
        ACT_CSR: rd.kind = RD_BRANCH;
        ACT_TRAP: rd.kind = RD_TRAP;
        ACT_XRET: rd.kind = RD_TRAP_RET;
        ACT_FENCE_I: rd.kind = RD_FENCE_I;
        default: begin
          // Register operands other than x0 are unknown here unless the run names their
          // values, so flush everything instead
          rd.kind = RD_SFENCE;
          if (e.enc[19:15] != 5'd0 && sfence_rs1_known) begin
            rd.sfence.addr_valid = 1'b1;
            rd.sfence.addr = sfence_rs1;
          end
          if (e.enc[24:20] != 5'd0 && sfence_rs2_known) begin
            rd.sfence.asid_valid = 1'b1;
            rd.sfence.asid = ASID_W'(sfence_rs2);
          end
          if ((e.enc[19:15] != 5'd0 && !sfence_rs1_known) ||
              (e.enc[24:20] != 5'd0 && !sfence_rs2_known))
            rd.sfence = '0;
          if (e.enc[19:15] != 5'd0 || e.enc[24:20] != 5'd0) begin
            if (rd.sfence == '0) sfence_widened++;
          end
        end
      endcase
      pend.valid = 1;
      pend.act = act;
      pend.rd = rd;
      pend.e = e;
      pend.window = loop_window_open;
      pend.dispatch_window = dispatch_window_open;
      pend.fall_unseen = act == ACT_BRANCH && to_fall_through(e) && u.pred_next == e.next_pc;
      pend.csr_sent = 0;
      pend.csr_due = cycle + resolve;
      pend.due = cycle + resolve + (act == ACT_CSR ? 1 : 0);
      pend.held = 0;
      if (act inside {ACT_FENCE_I, ACT_SFENCE} && fence_hold > 0 && fence_hold_left != 0) begin
        pend.due += fence_hold;
        pend.held = 1;
        if (fence_hold_left > 0) fence_hold_left--;
      end
      squash = 1;
    end
    if (e.last) finish_pass();
  endtask

  // The one micro-op of a bad restart: the whole target, cause 1 (the vector is in M-mode), in
  // lane 0 and slot 0 of the entry after the named block
  task automatic accept_fault(int lane, uop_t u);
    string what;
    what = "";
    if (lane != 0) what = {what, $sformatf(" lane %0d;", lane)};
    if (u.pc != bad_pc) what = {what, $sformatf(" pc %h;", u.pc)};
    if (!u.exc.valid || u.exc.cause != 5'd1 || u.exc.upper)
      what = {
        what,
        $sformatf(" exc valid %0d cause %0d upper %0d;", u.exc.valid, u.exc.cause, u.exc.upper)
      };
    if (u.slot != '0 || u.ftq.pos != 1'b0)
      what = {what, $sformatf(" ftq pos %0d slot %0d;", u.ftq.pos, u.slot)};
    if (bad_entry_known && u.ftq.entry != bad_entry)
      what = {what, $sformatf(" ftq entry %0d expected %0d;", u.ftq.entry, bad_entry)};
    if (what != "")
      fail($sformatf(
           "fault micro-op of the bad restart of cycle %0d to %h:%s", bad_sent_cycle, bad_pc, what
           ));
    fault_uops++;
    fault_ftq = u.ftq;
    bad_wait = 0;
    bad_fault_taken = 1;
    fault_trap_at = cycle + fault_trap_gap;
  endtask

  task automatic retire_one(rob_t r);
    logic [63:0] fall;
    fall = r.e.pc + 64'(inst_len(r.e.enc));
    if (!r.e.handler && r.act != ACT_TRAP) retired_trace++;
    if (r.window && !r.e.handler && is_loop_exit(r.e.pc) && r.e.next_pc == fall) begin
      loop_exits_seen++;
      loop_seen_at[r.e.pc]++;
    end
    if (r.dispatch_window && !r.e.handler && is_dispatch(r.e.pc)) dispatch_seen++;
    if (recover != null) begin
      string what;
      what = recover.retire(r.ftq, r.e.pc, model);
      if (what != "") fail(what);
    end
    if (r.act != ACT_TRAP) model.commit(r.e.pc, r.e.enc, r.e.next_pc);
    if (r.act == ACT_FENCE_I && !r.e.handler && trace.patch_of.exists(r.e.index)) begin
      string patches[$];
      patches = trace.patch_of[r.e.index];
      foreach (patches[i]) begin
        patch_out.push_back(patches[i]);
        patch_copy(patches[i]);
      end
    end
    if (last_ret_valid && last_ret_ftq != r.ftq) begin
      cand_valid = 1;
      cand_ftq   = last_ret_ftq;
    end
    last_ret_valid = 1;
    last_ret_ftq = r.ftq;
    last_exec_valid = r.act != ACT_TRAP;
    last_exec = r;
  endtask

  // Straight-line handler from the image, ending in mret back to the interrupted instruction
  task automatic enter_handler(logic [63:0] resume_pc, priv_e resume_priv);
    expect_t list[$];
    expect_t e;
    logic [63:0] pc;
    pc = handler_addr;
    for (int i = 0; i < HANDLER_MAX; i++) begin
      e.index = -1;
      e.handler = 1;
      e.pc = pc;
      e.enc = {read_half(pc + 2), read_half(pc)};
      if (e.enc[1:0] != 2'b11) e.enc[31:16] = '0;
      e.rvc  = e.enc[1:0] != 2'b11;
      e.priv = PRIV_M;
      e.last = 0;
      if (is_ctrl(e.enc) || is_env_trap(e.enc))
        fail($sformatf("interrupt handler at %h holds a control transfer at %h", handler_addr, pc));
      if (e.enc == ENC_MRET) begin
        e.next_pc   = resume_pc;
        e.next_priv = resume_priv;
        list.push_back(e);
        break;
      end
      pc = pc + 64'(inst_len(e.enc));
      e.next_pc = pc;
      e.next_priv = PRIV_M;
      list.push_back(e);
      if (i == HANDLER_MAX - 1)
        fail($sformatf("no mret within %0d handler instructions", HANDLER_MAX));
    end
    for (int i = list.size() - 1; i >= 0; i--) exp_q.push_front(list[i]);
    in_handler = 1;
  endtask

  // Interrupt at the oldest instruction held, or after the youngest retired one
  task automatic try_interrupt(output bit sent, output be_redirect_t rd);
    expect_t e;
    sent = 0;
    rd = '0;
    rd.kind = RD_TRAP;
    rd.target = handler_addr;
    rd.priv = PRIV_M;
    if (rob.size() != 0) begin
      rd.ftq  = rob[0].ftq;
      rd.slot = rob[0].slot;
      for (int i = rob.size() - 1; i >= 0; i--) begin
        exp_q.push_front(rob[i].e);
        if (!rob[i].e.handler) matched--;
      end
      enter_handler(rob[0].e.pc, rob[0].e.priv);
      rob.delete();
      sent = 1;
    end else if (last_exec_valid && peek(e)) begin
      rd.ftq   = last_exec.ftq;
      rd.slot  = last_exec.slot;
      rd.after = 1;
      enter_handler(e.pc, e.priv);
      irqs_after++;
      sent = 1;
    end
    if (sent) irqs++;
  endtask

  // Interrupt to a vector that is not canonical, at the oldest instruction held or after the
  // youngest retired one. What is held is replayed after the trap at the fault micro-op.
  task automatic try_bad_interrupt(output bit sent, output be_redirect_t rd);
    expect_t e;
    sent = 0;
    rd = '0;
    rd.kind = RD_TRAP;
    rd.target = bad_target + 64'(2 * (next_random() % 2048));
    rd.priv = PRIV_M;
    if (rob.size() != 0) begin
      rd.ftq = rob[0].ftq;
      rd.slot = rob[0].slot;
      resume_pc = rob[0].e.pc;
      resume_priv = rob[0].e.priv;
      for (int i = rob.size() - 1; i >= 0; i--) begin
        exp_q.push_front(rob[i].e);
        if (!rob[i].e.handler) matched--;
      end
      rob.delete();
      sent = 1;
    end else if (last_exec_valid && peek(e)) begin
      rd.ftq = last_exec.ftq;
      rd.slot = last_exec.slot;
      rd.after = 1;
      resume_pc = e.pc;
      resume_priv = e.priv;
      sent = 1;
    end
    if (sent) begin
      bad_pc = rd.target;
      bad_entry_known = 1;
      bad_entry = rd.ftq.entry + 1'b1;
      in_handler = 1;
    end
  endtask

  // A back-end redirect from the pending instruction will be sent in the next cycle. Called
  // between edges, where plan() of the coming edge arms it. Interrupts are not foreseen.
  function automatic bit redirect_next(output rd_kind_e kind);
    kind = pend.rd.kind;
    return !done && pend.valid && !rd_arm_q && pend.due <= cycle + 2 &&
        (pend.act != ACT_CSR || pend.csr_sent) && !sync_rlast;
  endfunction

  // The pending branch's redirect ahead of its time, or else a refetch after the youngest
  // instruction held. Either retires everything held once it is sent. When nothing is held,
  // an interrupt after the youngest retired instruction.
  function automatic bit early_redirect(output be_redirect_t rd, output bit from_pend,
                                       output bit as_irq);
    expect_t e;
    ctrl_t c;
    rd = '0;
    from_pend = 0;
    as_irq = 0;
    // Each early redirect retires what is held, and the next one waits for a new instruction of
    // the program, so a redirect it restarts in front of cannot repeat for ever
    if (matched <= early_matched) return 0;
    if (!pend.valid && rob.size() == 0 && !in_handler && last_exec_valid &&
        exp_q.size() + trace.size() - next_index > 0) begin
      rd.kind = RD_TRAP;
      rd.target = handler_addr;
      rd.priv = PRIV_M;
      rd.ftq = last_exec.ftq;
      rd.slot = last_exec.slot;
      rd.after = 1;
      as_irq = 1;
      return 1;
    end
    if (pend.valid) begin
      if (pend.act != ACT_BRANCH || pend.held) return 0;
      rd = pend.rd;
      from_pend = 1;
      return 1;
    end
    if (rob.size() == 0 || in_handler) return 0;
    e = rob[$].e;
    c = decode_ctrl(e.enc);
    rd.kind = RD_BRANCH;
    rd.ftq = rob[$].ftq;
    rd.slot = rob[$].slot;
    // A jump to the next instruction is still taken
    rd.taken = c.jal || c.jalr || (c.cond && e.next_pc != e.pc + 64'(inst_len(e.enc)));
    rd.target = e.next_pc;
    rd.priv = e.next_priv;
    return 1;
  endfunction

  // Place in the ROB of the oldest held instruction an aimed interrupt names, or -1. The
  // instance an interrupt has already stopped is skipped when the handler returns to it.
  function automatic int irq_at_position();
    foreach (rob[i]) begin
      if (rob[i].e.handler || rob[i].e.index == irq_at_index || rob[i].act == ACT_TRAP) continue;
      foreach (irq_at_pc[k]) if (irq_at_pc[k] == rob[i].e.pc) return i;
    end
    return -1;
  endfunction

  // With +IRQ_AT_ONCE an aimed instruction older than the pending branch takes its interrupt
  // first, as a back end that traps at its oldest instruction would
  function automatic bit aimed_before_pend();
    int at;
    if (!irq_at_once || !pend.valid || pend.act != ACT_BRANCH || pend.held || rd_arm_q) return 0;
    at = irq_at_position();
    return at >= 0 && rob[at].e.index < pend.e.index;
  endfunction

  // Outputs for the next cycle
  task automatic plan();
    longint next;
    bit irq_sent;
    be_redirect_t irq_rd;
    be_redirect_t early_rd;
    bit from_pend;
    bit as_irq;
    bit internal_now;
    next = cycle + 1;
    internal_now = i_win_redirect.valid && i_win_redirect.src inside {SRC_ALIGN, SRC_DEC};
    if (internal_now) internal_wins++;

    while (rob.size() != 0 && rob[0].accepted + resolve <= next) retire_one(rob.pop_front());

    csr_valid_q <= 1'b0;
    if (pend.valid && pend.act == ACT_CSR && !pend.csr_sent && pend.csr_due <= next) begin
      csr_write_t writes[$];
      csr_write_t w;
      if (trace.csr_of.exists(pend.e.index)) writes = trace.csr_of[pend.e.index];
      if (fectl_write_at(pend.e.pc) >= 0) begin
        writes.push_back('{addr: CSR_FECTL, data: fectl_value[fectl_write_at(pend.e.pc)]});
        fectl_writes++;
      end
      if (writes.size() != 1)
        fail($sformatf("%0d C lines after %s", writes.size(), describe(pend.e)));
      w = writes[0];
      if (w.addr == CSR_SATP) satp_out.push_back(w.data);
      csr_q <= w;
      csr_valid_q <= 1'b1;
      pend.csr_sent = 1;
    end

    irq_q <= 1'b0;
    boot_q <= 1'b0;
    rd_arm_q <= 1'b0;
    aim_q <= 1'b0;
    early_q <= 1'b0;
    wrong_q <= 1'b0;
    if (pend.valid && pend.due <= next && (pend.act != ACT_CSR || pend.csr_sent)) begin
      rd_arm_q <= 1'b1;
      rd_q <= pend.rd;
      rd_src_q <= SRC_PENDING;
      rd_wait_q <= rd_arm_q ? rd_wait_q + 1 : 0;
    end else if (fault_trap_at >= 0 && next >= fault_trap_at) begin
      be_redirect_t rd;
      rd = '0;
      rd.kind = RD_TRAP;
      rd.ftq = fault_ftq;
      rd.target = resume_pc;
      rd.priv = resume_priv;
      irq_q <= 1'b1;
      rd_q <= rd;
      rd_src_q <= SRC_FAULT_TRAP;
      fault_trap_at = -1;
    end else if (bad_walk_at > 0 && next == bad_walk_at) begin
      // Names no live block, like the boot redirect
      be_redirect_t rd;
      rd = '0;
      rd.kind = RD_TRAP;
      rd.ftq.entry = FTQ_ENTRY_W'(FTQ_ENTRIES - 1);
      rd.target = bad_target;
      rd.priv = PRIV_M;
      bad_pc = bad_target;
      bad_entry_known = 0;
      resume_pc = trace.pc[0];
      resume_priv = trace.priv[0];
      in_handler = 1;
      irq_q <= 1'b1;
      rd_q <= rd;
      rd_src_q <= SRC_BAD;
    end else if (bad_every > 0 && next >= bad_next && !pend.valid && !in_handler &&
                 !bad_fault_taken && !bad_wait) begin
      try_bad_interrupt(irq_sent, irq_rd);
      if (irq_sent) begin
        irq_q <= 1'b1;
        rd_q <= irq_rd;
        rd_src_q <= SRC_BAD;
      end
    end else if (decoy_every > 0 && pend.valid && pend.act == ACT_BRANCH && !pend.held &&
                 pend.due == next + 1 && wrong_valid && ++decoy_branches % decoy_every == 0) begin
      be_redirect_t rd;
      rd = '0;
      rd.kind = RD_BRANCH;
      rd.ftq = wrong_ftq;
      rd.slot = wrong_slot;
      rd.taken = 1'b1;
      rd.target = wrong_pc + 64'(2 * (next_random() % 64));
      rd.priv = pend.e.priv;
      early_q <= 1'b1;
      rd_q <= rd;
      rd_src_q <= SRC_DECOY;
    end else if (fence_lead && pend.valid && pend.act == ACT_FENCE_I && pend.due == next + 1) begin
      be_redirect_t rd;
      rd = pend.rd;
      rd.kind = RD_BRANCH;
      rd.taken = 1'b0;
      early_q <= 1'b1;
      rd_q <= rd;
      rd_src_q <= SRC_DECOY;
    end else if (after_internal > 0 && internal_now && internal_wins % after_internal == 0 &&
                 early_redirect(early_rd, from_pend, as_irq)) begin
      early_q <= 1'b1;
      rd_q <= early_rd;
      rd_src_q <= SRC_EARLY;
      early_pending = from_pend;
      early_irq = as_irq;
    end else if (follow_at == next && !pend.valid && !in_handler) begin
      try_interrupt(irq_sent, irq_rd);
      if (irq_sent) begin
        irq_q <= 1'b1;
        rd_q <= irq_rd;
        rd_src_q <= SRC_IRQ;
        follows++;
      end
    end else if (irq_at_pc.size() > 0 && (!pend.valid || aimed_before_pend()) && !in_handler &&
                 irq_at_position() >= 0) begin
      // The instructions before it retire now, so the interrupt names the aimed one
      int at;
      logic [63:0] aimed_pc;
      at = irq_at_position();
      irq_at_index = rob[at].e.index;
      aimed_pc = rob[at].e.pc;
      repeat (at) retire_one(rob.pop_front());
      try_interrupt(irq_sent, irq_rd);
      if (irq_sent) begin
        irq_q <= 1'b1;
        rd_q <= irq_rd;
        rd_src_q <= SRC_IRQ;
        irq_at_count++;
        if (irq_at_once)
          for (int k = irq_at_pc.size() - 1; k >= 0; k--)
          if (irq_at_pc[k] == aimed_pc) irq_at_pc.delete(k);
        // The younger branch is replayed after the handler, and its redirect with it
        pend.valid = 0;
        squash = 0;
      end
    end else if (irq_every > 0 && next >= irq_next && !pend.valid && !in_handler &&
                 (!irq_progress || retired_trace > retired_at_irq)) begin
      try_interrupt(irq_sent, irq_rd);
      if (irq_sent) begin
        irq_q <= 1'b1;
        rd_q <= irq_rd;
        rd_src_q <= SRC_IRQ;
        irq_next = next + irq_every;
        retired_at_irq = retired_trace;
      end
    end else if (aim_gap > 0 && next >= aim_next &&
                 early_redirect(early_rd, from_pend, as_irq)) begin
      aim_q <= 1'b1;
      rd_q <= early_rd;
      rd_src_q <= SRC_EARLY;
      early_pending = from_pend;
      early_irq = as_irq;
    end else if (at_wrong_target > 0 && (wrong_shown + 1) % longint'(at_wrong_target) == 0 &&
                 early_redirect(early_rd, from_pend, as_irq)) begin
      wrong_q <= 1'b1;
      rd_q <= early_rd;
      rd_src_q <= SRC_EARLY;
      early_pending = from_pend;
      early_irq = as_irq;
    end

    retire_valid_q <= 1'b0;
    if (cand_valid && (!named_valid || cand_ftq != named_ftq) && !(pend.valid && pend.held) &&
        !(retire_hold > 0 && retire_hold_every > 0 && next % retire_hold_every < retire_hold)) begin
      retire_valid_q <= 1'b1;
      retire_ftq_q   <= cand_ftq;
      named_valid = 1;
      named_ftq = cand_ftq;
    end

    ready_q <= int'(next_random() % 100) >= stall_pct;
  endtask

  // Everything seen in the cycle that just ended
  task automatic observe();
    int first;

    if (at_wrong_target > 0 && wrong_bundle()) wrong_shown++;
    if (aim_gap > 0 && i_correct.valid && i_correct.misselect && i_p2.valid) begin
      bit known;
      known = 0;
      for (int i = 0; i < AIM_STARTS; i++)
      if (aim_start_valid[i] && aim_start[i] == i_p2.start[0]) known = 1;
      if (!known) begin
        aim_start[aim_slot] = i_p2.start[0];
        aim_start_valid[aim_slot] = 1'b1;
        aim_slot = (aim_slot + 1) % AIM_STARTS;
      end
    end

    if (hist_armed && cycle > hist_rd_cycle && i_p2_pred.valid) check_history();

    if (lat_armed) begin
      if (i_events.icache_miss || i_events.itlb_miss) lat_clean = 0;
      if (cycle > lat_start && i_uop_valid[0]) begin
        if (lat_clean) begin
          lat_clean_count++;
          if (cycle - lat_start > lat_worst) lat_worst = cycle - lat_start;
        end else lat_miss_count++;
        lat_armed = 0;
      end
    end

    first = first_lane(i_uop_valid);
    bundle_held = first >= 0 && !o_uop_ready && !o_redirect_valid;
    if (first >= 0) held_first = i_uop[first];

    if (o_redirect_valid) on_redirect_sent();
    else if (o_uop_ready && |i_uop_valid) begin
      last_accept = cycle;
      for (int lane = 0; lane < DEC_WIDTH; lane++) begin
        if (i_uop_valid[lane] && !done) accept_lane(lane, i_uop[lane]);
      end
    end

    if (fault_seen && cycle - fault_cycle >= fault_quiet) begin
      if (!i_meet_ok) fail("a required meeting was not reached (see the MEET line)");
      check_recover_count();
      $display(
          "tb_ifu: PASS %s seed %0d: expected fault at %h seen and fetch stayed quiet for %0d cycles, %0d instructions matched before it",
          prog_name, seed, fault_pc, fault_quiet, matched);
      done = 1;
      $finish;
    end
    if (!fault_seen && cycle - last_accept > longint'(watchdog))
      fail($sformatf(
           "watchdog: no micro-op accepted for %0d cycles, %0d of %0d instructions matched",
           watchdog,
           matched,
           trace.size()
           ));
    if (cycle > max_cycles)
      fail($sformatf(
           "MAX_CYCLES reached with %0d of %0d instructions matched", matched, trace.size()));
  endtask

  // The IFU leaves reset one cycle after i_rst_n rises, so the first cycle with
  // i_rst_n high is still a reset cycle for the back end's plans
  logic ifu_rst_n_q = 1'b0;

  // Sampled at the falling edge and dropped at the rising one. An align or decode redirect
  // that wins in the same cycle is left alone, or the two could keep meeting with no progress.
  always @(i_clk) aim_fire <= !i_clk && i_rst_n && ifu_rst_n_q && aim_q && aim_hit && !i_win_redirect.valid;
  always @(i_clk)
    wrong_fire <= !i_clk && i_rst_n && ifu_rst_n_q && wrong_q && !i_win_redirect.valid && wrong_bundle();

  always @(posedge i_clk) begin
    ifu_rst_n_q <= i_rst_n;
    if (!i_rst_n || !ifu_rst_n_q) reset_state();
    else if (!done) begin
      cycle++;
      observe();
      if (!done) plan();
    end
  end

endmodule
