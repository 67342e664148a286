// Predictor cluster testbench: the six predictor units against a synthetic program
module tb_pred;
  import lk_pkg::*;
  import tb_pred_pkg::*;

  localparam longint FETCH_LAT = 3;
  localparam longint DEC_LAT = 1;
  localparam longint RESOLVE = 8;
  localparam int BE_WIDTH = 8;
  localparam int RESET_CYCLES = 6;
  localparam int WALK_WAIT = 1200;
  localparam longint RETIRE_TIMEOUT = 3000;
  localparam longint MAX_CYCLES = 200000;
  localparam int PRINT_MAX = 10;
  localparam int TAGE_VISIT_MAX = 40000;
  // Visits to the tagged-table gadget, half of them to each copy
  localparam int TAGE_VISITS = 8;
  // Visits to the aging gadget with +TAGE_AGING, AGE_ROUNDS rounds each
  localparam int AGE_VISITS = 2;

  // Minimum activity for a passing run
  localparam int MIN_COMPARES = 3000;
  localparam int MIN_HIST_CHECKS = 200;
  localparam int MIN_RETIRED = 2000;
  localparam int MIN_DIR_CHECKS = 500;
  localparam int MIN_BTB_CHECKS = 300;
  localparam int MIN_IND_CHECKS = 20;
  localparam int MIN_QUIET_BLOCKS = 500;
  localparam int MIN_L0_CHECKS = 300;
  localparam int MIN_PAIRS = 500;
  localparam string TABLE_NAMES[3] = '{"direction", "target-array", "indirect"};

  // Retired blocks on their way into the update queue
  typedef struct {
    blk_rec      blk;
    upd_expect_t e;
  } handover_t;

  logic                clk;
  logic                rst_n;

  // Redirect and restart
  redirect_t           redirect;
  restart_t            restart;
  priv_e               priv;
  int_redirect_t       dec_redirect;
  int_redirect_t       align_redirect;
  logic                be_redirect_valid;
  be_redirect_t        be_redirect;
  logic                satp_sv39;
  logic                csr_valid;
  csr_write_t          csr;

  // Predictor pipeline
  p0_lookup_t          p0;
  hist_snap_t    [1:0] p0_snap;
  p0_lookup_t          p1;
  p0_lookup_t          p2;
  hist_snap_t    [1:0] p2_snap;
  l0_result_t          p2_claim;
  logic                l0_enable;
  logic                pred_enable;
  logic                dual_enable;
  sel_write_t          sel_upd;
  sel_entry_t    [1:0] sel_entry;
  sel_write_t          sel_write;
  logic                sel_hold;
  logic                prefetch_enable;
  l0_result_t          l0;
  l0_write_t           l0_write;
  logic                l0_claim;
  logic                l0_lone;
  btb_result_t   [1:0] btb_result;
  logic          [1:0] btb_result_valid;
  dir_pred_t     [1:0] dir_pred;
  logic          [1:0] dir_pred_valid;
  ind_result_t   [1:0] ind_result;
  ras_top_t            ras_top;
  ras_spec_op_t  [1:0] ras_spec_op;
  ras_recover_t        ras_recover;
  ras_bad_t            ras_bad_restart;
  ras_commit_t   [1:0] ras_commit;
  pred_block_t   [1:0] p2_pred;
  p2_correct_t         p2_correct;

  // FTQ
  logic                ftq_stall;
  logic                ftq_restart_ok;
  ftq_idx_t            ftq_wr_idx;
  ftq_recover_t        ftq_hist_rd;
  retire_block_t [1:0] retire_block;
  logic                retire_ready;
  fetch_req_t          fetch_req;
  logic                fetch_ready;
  probe_t              probe;
  logic                probe_ready;
  ftq_idx_t      [1:0] align_rd_idx;
  ftq_pred_t     [1:0] align_rd;
  align_actual_t [1:0] align_actual;
  logic                retire_valid;
  ftq_idx_t            retire_ftq;

  // Table updates
  dir_update_t         dir_upd;
  btb_update_t         btb_upd;
  ind_update_t         ind_upd;
  logic                dir_upd_room;
  logic                btb_upd_room;
  logic                ind_upd_room;
  walk_t               walk;

  // Events
  logic                ev_override;
  logic                ev_misselect;
  restart_c2_t     restart_c2;
  restart_rd_t   restart_read;
  logic                ev_redirect_be;
  logic                ev_redirect_dec;
  logic                ev_redirect_align;

  initial clk = 1'b0;
  always #1 clk = !clk;

  lk_hist u_hist (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_boot_pc          (XLEN'(ENTRY_PC)),
      .i_be_redirect_valid(be_redirect_valid),
      .i_be_redirect      (be_redirect),
      .i_dec_redirect     (dec_redirect),
      .i_align_redirect   (align_redirect),
      .o_redirect         (redirect),
      .o_restart          (restart),
      .o_restart_read     (restart_read),
      .o_priv             (priv),
      .i_satp_sv39        (satp_sv39),
      .i_csr_valid        (csr_valid),
      .i_csr              (csr),
      .o_p0               (p0),
      .o_p0_snap          (p0_snap),
      .o_p1               (p1),
      .o_p2               (p2),
      .o_p2_snap          (p2_snap),
      .o_p2_claim         (p2_claim),
      .o_l0_enable        (l0_enable),
      .o_pred_enable      (pred_enable),
      .o_dual_enable      (dual_enable),
      .o_prefetch_enable  (prefetch_enable),
      .i_l0               (l0),
      .i_p2_correct       (p2_correct),
      .i_p2_pred          (p2_pred),
      .i_sel_hold         (sel_hold),
      .i_restart_c2   (restart_c2),
      .i_ftq_stall        (ftq_stall),
      .i_ftq_restart_ok   (ftq_restart_ok),
      .i_ftq_wr_idx       (ftq_wr_idx),
      .i_ftq_rd           (ftq_hist_rd),
      .i_retire           (retire_block),
      .o_retire_ready     (retire_ready),
      .o_dir_upd          (dir_upd),
      .o_btb_upd          (btb_upd),
      .o_ind_upd          (ind_upd),
      .i_dir_room         (dir_upd_room),
      .i_btb_room         (btb_upd_room),
      .i_ind_room         (ind_upd_room),
      .o_sel_upd          (sel_upd),
      .o_walk             (walk),
      .o_ras_recover      (ras_recover),
      .o_ras_bad_restart  (ras_bad_restart),
      .o_ras_commit       (ras_commit),
      .o_ev_redirect_be   (ev_redirect_be),
      .o_ev_redirect_dec  (ev_redirect_dec),
      .o_ev_redirect_align(ev_redirect_align)
  );

  lk_btb u_btb (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_p0       (p0),
      .i_p1       (p1),
      .i_l0_enable(l0_enable),
      .o_l0       (l0),
      .i_l0_write (l0_write),
      .i_l0_claim (l0_claim),
      .i_l0_lone  (l0_lone),
      .i_corrected(p2_correct.valid),
      .o_p1_result(btb_result),
      .o_p1_valid (btb_result_valid),
      .i_upd      (btb_upd),
      .o_upd_room (btb_upd_room),
      .i_walk     (walk)
  );

  lk_bp_dir u_bp_dir (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_p0      (p0),
      .i_p0_snap (p0_snap),
      .o_p1_dir  (dir_pred),
      .o_p1_valid(dir_pred_valid),
      .i_upd     (dir_upd),
      .o_upd_room(dir_upd_room),
      .i_walk    (walk)
  );

  lk_ras_ind u_ras_ind (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_p0     (p0),
      .i_p0_snap(p0_snap),
      .o_ind    (ind_result),
      .o_ras_top(ras_top),
      .i_spec_op(ras_spec_op),
      .i_recover(ras_recover),
      .i_bad_restart(ras_bad_restart),
      .i_commit (ras_commit),
      .i_ind_upd     (ind_upd),
      .o_ind_upd_room(ind_upd_room),
      .i_walk        (walk)
  );

  lk_bp_sel u_bp_sel (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_p0          (p0),
      .i_p0_snap     (p0_snap),
      .i_restart_read(restart_read),
      .o_restart_c2(restart_c2),
      .i_p1          (p1),
      .i_p2          (p2),
      .i_p2_snap     (p2_snap),
      .i_p2_claim    (p2_claim),
      .i_pred_enable (pred_enable),
      .i_dual_enable (dual_enable),
      .i_p1_btb      (btb_result),
      .i_p1_btb_valid(btb_result_valid),
      .i_p1_dir      (dir_pred),
      .i_p1_dir_valid(dir_pred_valid),
      .i_ind         (ind_result),
      .i_ras_top     (ras_top),
      .i_ftq_wr_idx  (ftq_wr_idx),
      .i_sel_upd     (sel_upd),
      .i_walk        (walk),
      .o_pred        (p2_pred),
      .o_correct     (p2_correct),
      .o_l0_write    (l0_write),
      .o_l0_claim    (l0_claim),
      .o_l0_lone     (l0_lone),
      .o_ras_op      (ras_spec_op),
      .o_sel         (sel_entry),
      .o_sel_write   (sel_write),
      .o_sel_hold    (sel_hold),
      .o_ev_override (ev_override),
      .o_ev_misselect(ev_misselect)
  );

  lk_ftq u_ftq (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_p2_pred        (p2_pred),
      .o_wr_idx         (ftq_wr_idx),
      .o_stall          (ftq_stall),
      .o_restart_ok     (ftq_restart_ok),
      .o_hist_rd        (ftq_hist_rd),
      .o_retire         (retire_block),
      .i_retire_ready   (retire_ready),
      .i_redirect       (redirect),
      .i_restart        (restart),
      .i_prefetch_enable(prefetch_enable),
      .o_fetch_req      (fetch_req),
      .i_fetch_ready    (fetch_ready),
      .o_probe          (probe),
      .i_probe_ready    (probe_ready),
      .i_align_rd_idx   (align_rd_idx),
      .o_align_rd       (align_rd),
      .i_align_actual   (align_actual),
      .i_retire_valid   (retire_valid),
      .i_retire_ftq     (retire_ftq)
  );

  // Committed history as the back end's last redirect left it, for the monitor's fold check
  logic [GHIST_BUF-1:0] commit_ghist;

  lk_pred_monitor u_pred_mon (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_p2_pred      (u_ftq.i_p2_pred),
      .i_wr_idx       (u_ftq.o_wr_idx),
      .i_p2           (u_hist.o_p2),
      .i_p2_snap      (u_hist.o_p2_snap),
      .i_pred_enable  (u_hist.o_pred_enable),
      .i_l0_enable    (u_hist.o_l0_enable),
      .i_dual_enable  (u_hist.o_dual_enable),
      .i_ras_top      (u_ras_ind.o_ras_top),
      .i_redirect     (u_hist.o_redirect),
      .i_dir_upd      (u_hist.o_dir_upd),
      .i_btb_upd      (u_hist.o_btb_upd),
      .i_ind_upd      (u_hist.o_ind_upd),
      .i_l0_write     (u_btb.i_l0_write),
      .i_sel          (u_bp_sel.o_sel),
      .i_correct      (u_bp_sel.o_correct),
      .i_sel_write    (u_bp_sel.o_sel_write),
      .i_sel_upd      (u_hist.o_sel_upd),
      .i_retire       (u_hist.i_retire),
      .i_retire_ready (u_hist.o_retire_ready),
      .i_commit_ghist (commit_ghist),
      .i_ftq_stall    (u_ftq.o_stall),
      .i_restart      (restart),
      .o_dropped_be   (),
      .o_dropped_align()
  );

  // Room rule of the table updates
  lk_upd_room_mon u_upd_room (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_p0          (u_hist.o_p0),
      .i_walk        (u_hist.o_walk),
      .i_retire      (u_hist.i_retire),
      .i_retire_ready(u_hist.o_retire_ready),
      .i_dir_upd     (u_bp_dir.i_upd),
      .i_btb_upd     (u_btb.i_upd),
      .i_ind_upd     (u_ras_ind.i_ind_upd),
      .i_dir_room    (u_bp_dir.o_upd_room),
      .i_btb_room    (u_btb.o_upd_room),
      .i_ind_room    (u_ras_ind.o_ind_upd_room)
  );

  // Program and committed path
  tb_program                       prog;
  tb_program_gen                   gen;
  tb_golden                        gold;

  // Live blocks, oldest first, and the youngest retired one
  blk_rec                          blocks           [$];
  blk_rec                          last_retired;
  int                              next_seq;
  logic          [FTQ_ENTRY_W-1:0] next_entry;
  bit                              entry_free;
  bit                              restart_expected;
  pc_t                             restart_pc;
  pc_t                             last_next_pc;
  bit                              chain_known;
  hstate_t                         tail_state;
  bit                              carry_valid;
  bit                              prev_exit_call;
  prog_inst_t                      carry_inst;

  // Decode redirects waiting for their stage
  typedef struct {
    blk_rec  blk;
    int      idx;
    pc_t     target;
    ras_op_e ras;
    longint  due;
  } dec_pending_t;
  dec_pending_t                     dec_queue              [          $];

  // History and stack expected for the first block after a redirect
  bit                               hc_pending;
  longint                           hc_cycle;
  pc_t                              hc_start;
  hstate_t                          hc_state;
  logic           [FTQ_ENTRY_W-1:0] hc_entry;
  bit                               hc_entry_known;

  // FTQ writes since the last redirect
  logic           [FTQ_ENTRIES-1:0] written_since_redirect;
  pc_t                              written_start          [FTQ_ENTRIES];
  bit                               prev_misselect;
  bit                               prev_override;
  int                               pair_writes;
  int                               pos1_redirects;
  int                               pos1_retires;
  int                               misselect_events;

  // Last prediction written into each FTQ entry
  pred_block_t                      written_pred           [FTQ_ENTRIES] [2];

  // Retired blocks whose table updates are still to be matched, oldest first
  upd_expect_t                      upd_queue              [          $];
  second_expect_t                   second_queue           [          $];
  sel_expect_t                      sel_queue              [          $];
  handover_t                        handover_queue         [          $];
  int                               handover_empty;
  int                               handover_empty_slots;
  blk_rec                           pair_prev;
  int                               second_expected;
  int                               second_writes;
  int                               second_checks;
  int                               sel_expected;
  int                               sel_writes;
  int                               sel_checks;
  int                               upd_dir_checks;
  int                               upd_btb_checks;
  int                               upd_ind_checks;
  int                               upd_quiet_blocks;
  int                               upd_required;
  int                               upd_weak;
  int                               upd_weak_written;
  int                               upd_cycles;
  bit                               upd_trace;

  // Redirect driven for the current cycle
  bit                               drv_any;
  rd_src_e                          drv_src;
  ftq_idx_t                         drv_ftq;
  slot_t                            drv_slot;
  logic           [FTQ_ENTRY_W-1:0] rd_idx_prev;

  // Knobs set by the directed tasks
  int                               fetch_stall_pct;
  int                               retire_skip_pct;
  bit                               retire_hold;
  bit                               be_freeze;
  bit                               irq_req;
  bit                               tage_req;
  pc_t                              tage_target;
  bit                               irq_after_req;
  bit                               inject_req;
  bit                               double_req;
  bit                               youngest_req;
  bit                               csr_req;
  logic           [       XLEN-1:0] csr_data;
  bit                               reset_redirect_req;
  bit                               releasing;

  // Counts
  longint                           cycle;
  longint                           last_retire_cycle;
  int                               errors;
  int                               hist_checks;
  int                               retired_blocks;
  int                               src_count              [          3];
  int                               double_count;
  int                               false_first;
  int                               refetch_count;
  int                               be_ret_redirects;
  int                               be_icall_redirects;
  int                               irq_count;
  int                               tage_visits;
  int                               irq_after_count;
  int                               trap_ret_count;
  int                               callret_pairs;
  int                               probes;
  int                               l0_hits;
  int                               overrides;
  int                               stall_cycles;
  int                               youngest_count;
  int                               restart_waits;
  int                               straddles;
  int                               resets_done;
  int                               reset_redirects;
  int                               retire_bursts;

  function automatic void fail(string text);
    errors++;
    if (errors <= PRINT_MAX) $display("[tb_pred] cycle %0d: %s", cycle, text);
    $error("[tb_pred] %s", text);
  endfunction

  // Harness state at reset
  function automatic void harness_reset();
    blocks.delete();
    dec_queue.delete();
    last_retired = null;
    next_entry = '0;
    entry_free = 1'b1;
    restart_expected = 1'b1;
    restart_pc = ENTRY_PC;
    chain_known = 1'b0;
    hs_reset(tail_state);
    carry_valid = 1'b0;
    hc_pending = 1'b1;
    hc_cycle = cycle;
    hc_start = ENTRY_PC;
    hs_reset(hc_state);
    commit_ghist <= '0;
    hc_entry_known = 1'b0;
    written_since_redirect = '0;
    prev_misselect = 1'b0;
    prev_override = 1'b0;
    upd_queue.delete();
    second_queue.delete();
    sel_queue.delete();
    handover_queue.delete();
    pair_prev = null;
    drv_any   = 1'b0;
    gold.reset(ENTRY_PC);
  endfunction

  // Keep the named block up to its first `keep` instructions, drop everything younger and
  // expect the restart at target with the state after the kept part
  function automatic void apply_redirect(blk_rec named, int keep, pc_t target, int slot, bit exec,
                                         bit taken);
    int pos;
    named.cut_valid = 1'b1;
    named.cut_exec = exec;
    named.cut_slot = slot;
    named.cut_taken = taken;
    pos = -1;
    foreach (blocks[i]) if (blocks[i] == named) pos = i;
    if (pos >= 0) begin
      while (blocks.size() > pos + 1) void'(blocks.pop_back());
    end else begin
      blocks.delete();
    end
    while (named.insts.size() > keep) void'(named.insts.pop_back());
    if (named.executed > keep) named.executed = keep;
    named.next_pc = target;
    for (int i = dec_queue.size() - 1; i >= 0; i--) begin
      if (dec_queue[i].blk.seq > named.seq ||
          (dec_queue[i].blk == named && dec_queue[i].idx >= keep))
        dec_queue.delete(i);
    end
    tail_state = named.after();
    written_since_redirect = '0;
    hc_pending = 1'b1;
    hc_cycle = cycle + 1;
    hc_start = target;
    hc_state = tail_state;
    hc_entry = named.entry + 1'b1;
    hc_entry_known = 1'b1;
    next_entry = named.entry + 1'b1;
    entry_free = 1'b0;
    restart_expected = 1'b1;
    restart_pc = target;
    last_next_pc = target;
    chain_known = 1'b1;
    carry_valid = 1'b0;
  endfunction

  function automatic blk_rec new_block(pc_t start, logic [FTQ_ENTRY_W-1:0] entry, logic pos,
                                       bit restart_blk);
    blk_rec b;
    b = new();
    b.seq = next_seq++;
    b.entry = entry;
    b.pos = pos;
    b.cut_valid = 1'b0;
    b.start = start;
    b.fetched = cycle;
    b.need_write = restart_blk;
    b.aligned = 1'b0;
    b.executed = 0;
    if (pos && entry != next_entry - 1'b1)
      fail($sformatf(
           "block %h took position 1 of entry %0d, expected %0d", start, entry, next_entry - 1'b1));
    else if (!pos && !entry_free && entry != next_entry)
      fail($sformatf("block %h took FTQ entry %0d, expected %0d", start, entry, next_entry));
    entry_free = 1'b0;
    if (!pos) next_entry = entry + 1'b1;
    blocks.push_back(b);
    return b;
  endfunction

  // Observe one cycle of the DUT
  task automatic observe();
    // Arbitration result
    if (redirect.valid != drv_any) begin
      fail($sformatf(
           "redirect valid %0b, a redirect was %0sdriven", redirect.valid, drv_any ? "" : "not "));
    end else if (drv_any &&
                 (redirect.src != drv_src || redirect.ftq != drv_ftq || redirect.slot != drv_slot)) begin
      fail($sformatf(
           "redirect won by %s %0d/%0d, expected %s %0d/%0d",
           redirect.src.name(),
           redirect.ftq.entry,
           redirect.slot,
           drv_src.name(),
           drv_ftq.entry,
           drv_slot
           ));
    end
    if (drv_any) src_count[drv_src]++;
    if (drv_any && drv_ftq.pos) pos1_redirects++;
    if (drv_any && drv_src == SRC_BE) commit_ghist <= GHIST_BUF'(hc_state.ghist);

    // Blocks written into the FTQ
    if (p2_pred[0].valid) begin
      if (hc_pending && cycle > hc_cycle) begin
        hist_snap_t want;
        ras_top_t   want_top;
        want = hs_snap(hc_state);
        want.ptr = p2_pred[0].snap.ptr;
        want_top = hs_top(hc_state);
        hist_checks++;
        if (p2_pred[0].start != hc_start)
          fail($sformatf(
               "first block after redirect starts at %h, expected %h", p2_pred[0].start, hc_start));
        if (p2_pred[0].snap != want)
          fail($sformatf(
               "block %h: history fold %h/%h/%h path %h, expected %h/%h/%h path %h",
               hc_start,
               p2_pred[0].snap.fold_idx,
               p2_pred[0].snap.fold_tag,
               p2_pred[0].snap.fold_tag2,
               p2_pred[0].snap.phist,
               want.fold_idx,
               want.fold_tag,
               want.fold_tag2,
               want.phist
               ));
        if (ras_top != want_top)
          fail($sformatf(
               "block %h: stack top %h %h %h, expected %h %h %h",
               hc_start,
               ras_top.top[0],
               ras_top.top[1],
               ras_top.top[2],
               want_top.top[0],
               want_top.top[1],
               want_top.top[2]
               ));
        if (hc_entry_known && ftq_wr_idx.entry != hc_entry)
          fail($sformatf(
               "block %h written to FTQ entry %0d, expected %0d",
               hc_start,
               ftq_wr_idx.entry,
               hc_entry
               ));
        hc_pending = 1'b0;
      end
      written_since_redirect[ftq_wr_idx.entry] = 1'b1;
      written_start[ftq_wr_idx.entry] = p2_pred[0].start;
      written_pred[ftq_wr_idx.entry][0] = p2_pred[0];
      written_pred[ftq_wr_idx.entry][1] = p2_pred[1];
      if (p2_pred[1].valid) pair_writes++;
      foreach (blocks[i]) begin
        if (blocks[i].need_write && blocks[i].entry == ftq_wr_idx.entry) begin
          blocks[i].need_write = 1'b0;
          if (p2_pred[0].start != blocks[i].start)
            fail($sformatf("restart block %h written as %h", blocks[i].start, p2_pred[0].start));
        end
      end
    end
    if (p2_pred[1].valid && !p2_pred[0].valid) fail("second block written without the first");

    // New fetch blocks: the restart first, then the FTQ's requests
    if (restart.valid) begin
      blk_rec b;
      if (!restart_expected) fail($sformatf("unexpected restart at %h", restart.pc));
      else if (restart.pc != restart_pc)
        fail($sformatf("restart at %h, expected %h", restart.pc, restart_pc));
      // The predictor may have written the block while the restart waited for an entry
      b = new_block(
          restart.pc,
          restart.ftq.entry,
          1'b0,
          !(written_since_redirect[restart.ftq.entry] &&
                      written_start[restart.ftq.entry] == restart.pc)
      );
      restart_expected = 1'b0;
      if (cycle > hc_cycle + 1) restart_waits++;
    end
    if (fetch_req.valid && fetch_ready && !drv_any) begin
      if (restart_expected) begin
        fail($sformatf("fetch request for entry %0d before the restart", fetch_req.entry));
      end else begin
        if (!fetch_req.blk_valid[0]) fail("fetch request without its first block");
        void'(new_block(fetch_req.start[0], fetch_req.entry, fetch_req.first_pos, 1'b0));
        if (fetch_req.blk_valid[1])
          void'(new_block(fetch_req.start[1], fetch_req.entry, 1'b1, 1'b0));
      end
    end

    // Event pulses, privilege and the unused second position
    if (ev_redirect_be != (drv_any && drv_src == SRC_BE) ||
        ev_redirect_dec != (drv_any && drv_src == SRC_DEC) ||
        ev_redirect_align != (drv_any && drv_src == SRC_ALIGN))
      fail($sformatf(
           "redirect events %0b%0b%0b do not name the winner",
           ev_redirect_be,
           ev_redirect_dec,
           ev_redirect_align
           ));
    if (ev_misselect != prev_misselect || ev_override != prev_override)
      fail($sformatf(
           "misselect and override events %0b%0b, corrections a cycle before %0b%0b",
           ev_misselect,
           ev_override,
           prev_misselect,
           prev_override
           ));
    prev_misselect = p2_correct.valid && p2_correct.misselect;
    prev_override  = p2_correct.valid && !p2_correct.misselect;
    if (ev_misselect) misselect_events++;
    if (priv != PRIV_M) fail($sformatf("privilege %s, every redirect sets M", priv.name()));

    take_handover();
    match_updates();

    // Coverage
    if (probe.valid && probe_ready) probes++;
    if (l0.hit && p1.valid && !redirect.valid && l0_enable) l0_hits++;
    if (ev_override) overrides++;
    if (ftq_stall) stall_cycles++;
  endtask

  // Retired blocks as the update queue takes them, in order. A block with nslots 0 there is
  // neither A nor B of the pair writes, so the block before it stays A.
  function automatic void take_handover();
    if (!retire_ready) return;
    for (int k = 0; k < 2; k++) begin
      handover_t h;
      if (!retire_block[k].valid) continue;
      if (handover_queue.size() == 0) begin
        fail($sformatf("block %h handed to the update queue, none retired", retire_block[k].start));
        continue;
      end
      h = handover_queue.pop_front();
      if (retire_block[k].start != h.blk.start || retire_block[k].ftq != ftq_idx_t
'{entry: h.blk.entry, pos: h.blk.pos}
          )
        fail($sformatf(
             "update queue took block %h (%0d/%0d), expected %h (%0d/%0d)",
             retire_block[k].start,
             retire_block[k].ftq.entry,
             retire_block[k].ftq.pos,
             h.blk.start,
             h.blk.entry,
             h.blk.pos
             ));
      if (retire_block[k].nslots == '0) begin
        handover_empty++;
        if (h.blk.insts.size() > 0)
          fail($sformatf(
               "block %h retired with nslots 0 after delivering %0d instructions",
               h.blk.start,
               h.blk.insts.size()
               ));
        continue;
      end
      if (h.blk.insts.size() == 0) begin
        handover_empty_slots++;
        if (handover_empty_slots <= PRINT_MAX)
          $display(
              "[tb_pred] cycle %0d block %h (%0d/%0d) delivered nothing, retired with nslots %0d (cut %0b at slot %0d, executed %0b)",
              cycle,
              h.blk.start,
              h.blk.entry,
              h.blk.pos,
              retire_block[k].nslots,
              h.blk.cut_valid,
              h.blk.cut_slot,
              h.blk.cut_exec
          );
      end
      expect_pair_writes(pair_prev, h.blk, h.e);
      pair_prev = h.blk;
    end
  endfunction

  // A block is done once the update of a younger block has been matched
  function automatic void finalize_update(upd_expect_t e);
    if (upd_quiet(e)) upd_quiet_blocks++;
    if (e.need_dir || e.need_btb || e.need_ind) upd_required++;
    if (e.weak_counter) upd_weak++;
    if (e.weak_counter && e.got_dir) upd_weak_written++;
    if ((e.need_dir && !e.got_dir) || (e.need_btb && !e.got_btb) || (e.need_ind && !e.got_ind))
      fail($sformatf(
           "retired block got updates %0b%0b%0b, needs %0b%0b%0b (dir, target, indirect): %s",
           e.got_dir,
           e.got_btb,
           e.got_ind,
           e.need_dir,
           e.need_btb,
           e.need_ind,
           upd_show(
               e
           )
           ));
  endfunction

  // Every update cycle belongs to one retired block. It goes to the oldest queued block with the
  // same start that may still take these tables and whose outcome the update matches, else to the
  // oldest one that may take them. Blocks it passes over are done.
  // Second-block target and select replacement writes, each against the oldest expectation it
  // matches. Required ones passed over are missing.
  function automatic void match_second_write(btb_update_t wr);
    int pick;
    second_writes++;
    pick = -1;
    foreach (second_queue[i]) begin
      if (second_queue[i].start == wr.start && second_queue[i].target == wr.second_target) begin
        pick = i;
        break;
      end
    end
    if (pick < 0) begin
      fail($sformatf(
           "second-block target %h written for block %h, which no retired pair needs",
           wr.second_target,
           wr.start
           ));
      return;
    end
    for (int i = 0; i < pick; i++) begin
      if (second_queue[0].required)
        fail($sformatf(
             "second-block target %h of block %h never written",
             second_queue[0].target,
             second_queue[0].start
             ));
      void'(second_queue.pop_front());
    end
    if (!wr.hit || wr.way != second_queue[0].way)
      fail($sformatf(
           "second-block target of block %h written with hit %0b way %0d, lookup way %0d",
           wr.start,
           wr.hit,
           wr.way,
           second_queue[0].way
           ));
    void'(second_queue.pop_front());
    second_checks++;
  endfunction

  function automatic void match_sel_write(sel_write_t wr);
    int pick;
    sel_writes++;
    pick = -1;
    foreach (sel_queue[i]) begin
      if (sel_queue[i].wr.key == wr.key && lk_pred_model::sel_stored_same(
              wr.entry, sel_queue[i].wr.entry
          )) begin
        pick = i;
        break;
      end
    end
    if (pick < 0) begin
      fail($sformatf(
           "select write %0d/%0d code %s from the update queue, which no retired pair needs",
           wr.key.table_id,
           wr.key.row,
           wr.entry.code.name()
           ));
      return;
    end
    for (int i = 0; i < pick; i++) begin
      if (sel_queue[0].required)
        fail($sformatf(
             "select replacement %0d/%0d never written",
             sel_queue[0].wr.key.table_id,
             sel_queue[0].wr.key.row
             ));
      void'(sel_queue.pop_front());
    end
    if (wr.entry.tag != sel_queue[0].wr.entry.tag)
      fail($sformatf(
           "select replacement %0d/%0d written with tag %h, expected %h",
           wr.key.table_id,
           wr.key.row,
           wr.entry.tag,
           sel_queue[0].wr.entry.tag
           ));
    void'(sel_queue.pop_front());
    sel_checks++;
  endfunction

  // Two blocks that move into the update queue in one cycle and ask for the same write make it
  // once. The testbench does not see those cycles, so a repeat of the last expectation is optional.
  function automatic void add_second(blk_rec a, pc_t target);
    bit repeated;
    repeated = second_queue.size() > 0 && second_queue[$].start == a.start &&
        second_queue[$].target == target;
    second_queue.push_back('{retired: cycle, required: !repeated, start: a.start,
                           way: a.lookup.btb_way, target: target});
    second_expected++;
  endfunction

  // Writes for A that retiring B asks for: B's own next start as A's second-block target, and on
  // B's alternate outcome A's select replacement, with its next start as the second-block target
  // unless B's exit already asked for one
  function automatic void expect_pair_writes(blk_rec a, blk_rec b, upd_expect_t e);
    bit exit_write;
    if (a == null || !a.lookup_valid || !b.lookup_valid) return;
    exit_write = e.exit_valid && is_direct_long(e.exit_type) && a.lookup.btb_hit &&
        e.exit_target != a.lookup.second_target;
    if (exit_write) add_second(a, e.exit_target);
    if (alt_happened(b)) begin
      sel_write_t wr;
      wr.valid = 1'b1;
      wr.key = lk_pred_model::block_sel_key(a.start, a.lookup.snap, a.lookup.dir.link);
      wr.entry = b.lookup.alt.repl;
      wr.entry.valid = 1'b0;
      wr.entry.conf = '0;
      wr.entry.tag = lk_pred_model::block_sel_tag(a.start, actual_upd(a));
      sel_queue.push_back('{retired: cycle, required: 1'b1, wr: wr});
      sel_expected++;
      if (!exit_write && b.lookup.alt.repl.code == SEL_LONG && a.lookup.btb_hit &&
          b.lookup.alt.repl_next != a.lookup.second_target)
        add_second(a, b.lookup.alt.repl_next);
    end
  endfunction

  // An update window carries the oldest waiting write of each table, so its writes may belong to
  // different blocks. Each goes to the oldest queued block with its start that may still take that
  // table and whose outcome it matches, else to the oldest that may take it. The blocks it passes
  // take no more writes of that table, and a block is done once every table has passed it.
  function automatic void match_updates();
    btb_update_t btb;
    bit          valid[3];
    pc_t         start[3];
    int          pick [3];
    btb = btb_upd;
    if (sel_upd.valid) match_sel_write(sel_upd);
    if (btb.valid && btb.second_valid && btb.known == '0 && !btb.long_valid) begin
      match_second_write(btb);
      btb.valid = 1'b0;
    end
    if (!dir_upd.valid && !btb.valid && !ind_upd.valid) return;
    upd_cycles++;
    if (upd_trace)
      $display(
          "[upd] cycle %0d dir %0b %h cond %h taken %h | btb %0b %h known %h | ind %0b %h %h",
          cycle,
          dir_upd.valid,
          dir_upd.start,
          dir_upd.cond,
          dir_upd.taken,
          btb.valid,
          btb.start,
          btb.known,
          ind_upd.valid,
          ind_upd.start,
          ind_upd.target
      );
    valid = '{dir_upd.valid === 1'b1, btb.valid === 1'b1, ind_upd.valid === 1'b1};
    start = '{dir_upd.start, btb.start, ind_upd.start};
    for (int t = 0; t < 3; t++) begin
      int    first;
      string diff;
      if (!valid[t]) continue;
      first   = -1;
      pick[t] = -1;
      foreach (upd_queue[i]) begin
        if (upd_queue[i].start == start[t] && upd_accepts(
                upd_queue[i], t == 0, t == 1, t == 2
            )) begin
          if (first < 0) first = i;
          if (table_differences(upd_queue[i], t, btb) == "") begin
            pick[t] = i;
            break;
          end
        end
      end
      if (pick[t] < 0) pick[t] = first;
      if (pick[t] < 0) begin
        fail($sformatf(
             "%s update of block %h belongs to no retired block that needs one",
             TABLE_NAMES[t],
             start[t]
             ));
        foreach (upd_queue[i])
        if (upd_queue[i].start == start[t] && errors <= PRINT_MAX)
          $display("  queued %s", upd_show(upd_queue[i]));
        continue;
      end
      for (int i = 0; i <= pick[t]; i++) upd_queue[i].done[t] = 1'b1;

      diff = table_differences(upd_queue[pick[t]], t, btb);
      if (diff != "") begin
        fail($sformatf("update of block %h differs in:%s", start[t], diff));
        if (errors <= PRINT_MAX) begin
          $display("  expected %s", upd_show(upd_queue[pick[t]]));
          $display("  dir %0b cond %h taken %h", dir_upd.valid, dir_upd.cond, dir_upd.taken);
          $display("  target %0b hit %0b/%0d known %h long %0b/%0d %h", btb.valid, btb.hit,
                   btb.way, btb.known, btb.long_valid, btb.long_slot, btb.long_target);
          $display("  indirect %0b target %h ipath %h link %h", ind_upd.valid, ind_upd.target,
                   ind_upd.ipath, ind_upd.link);
        end
      end
      case (t)
        0: begin
          upd_queue[pick[t]].got_dir = 1'b1;
          upd_dir_checks++;
        end
        1: begin
          upd_queue[pick[t]].got_btb = 1'b1;
          upd_btb_checks++;
        end
        default: begin
          upd_queue[pick[t]].got_ind = 1'b1;
          upd_ind_checks++;
        end
      endcase
    end
    while (upd_queue.size() > 0 && upd_queue[0].done[0] && upd_queue[0].done[1] &&
           upd_queue[0].done[2])
    finalize_update(upd_queue.pop_front());
  endfunction

  function automatic string table_differences(upd_expect_t e, int t, btb_update_t btb);
    return
        upd_differences(e, (t == 0) ? dir_upd : '0, (t == 1) ? btb : '0, (t == 2) ? ind_upd : '0);
  endfunction

  // Retire the youngest block whose instructions all executed
  task automatic do_retire();
    blk_rec cand;
    int     upto;
    retire_valid <= 1'b0;
    cand = null;
    upto = -1;
    foreach (blocks[i]) begin
      if (!blocks[i].aligned || blocks[i].executed < blocks[i].insts.size()) break;
      if (blocks[i].insts.size() > 0) begin
        cand = blocks[i];
        upto = i;
      end
    end
    if (cand == null || retire_hold || $urandom_range(0, 99) < retire_skip_pct) return;
    retire_valid <= 1'b1;
    retire_ftq   <= '{entry: cand.entry, pos: cand.pos};
    if (cand.pos) pos1_retires++;
    for (int i = 0; i <= upto; i++) begin
      upd_expect_t e;
      blk_rec      b;
      b = blocks.pop_front();
      e = upd_expect_new(b, cycle);
      upd_queue.push_back(e);
      handover_queue.push_back('{blk: b, e: e});
      if (upd_trace)
        $display("[ret] cycle %0d %s dir %h", cycle, upd_show(e), e.blk.lookup.dir.taken);
    end
    retired_blocks += upto + 1;
    last_retired = cand;
    last_retire_cycle = cycle;
  endtask

  // Back end: execute in order against the golden path, redirect on the first difference
  task automatic do_back_end(output bit valid, output be_redirect_t rd, output blk_rec named,
                             output int keep, output pc_t target);
    int n;
    valid = 1'b0;
    rd = '0;
    named = null;
    n = 0;

    // Interrupt after the youngest retired instruction, with nothing executed beyond it
    if (irq_after_req && last_retired != null && !gold.in_handler) begin
      bit idle;
      idle = 1'b1;
      foreach (blocks[i]) if (blocks[i].executed > 0) idle = 1'b0;
      if (idle && last_retired.insts.size() > 0) begin
        fe_inst_t x;
        x = last_retired.insts[last_retired.insts.size()-1];
        valid = 1'b1;
        rd.kind = RD_TRAP;
        rd.ftq = '{entry: last_retired.entry, pos: last_retired.pos};
        rd.slot = slot_t'(x.slot);
        rd.taken = x.taken;
        rd.after = 1'b1;
        rd.target = XLEN'(VECTOR_PC);
        rd.priv = PRIV_M;
        named = last_retired;
        keep = last_retired.insts.size();
        target = VECTOR_PC;
        gold.trap(VECTOR_PC);
        irq_after_req = 1'b0;
        irq_after_count++;
        return;
      end
    end
    if (be_freeze) return;

    // Redirect at the youngest block of a full FTQ once everything in it has executed
    if (youngest_req && !irq_after_req && ftq_stall_seen() && blocks.size() > 0) begin
      blk_rec y;
      bit     drained;
      y = blocks[blocks.size()-1];
      drained = 1'b1;
      foreach (blocks[i])
      if (!blocks[i].aligned || blocks[i].executed < blocks[i].insts.size()) drained = 1'b0;
      if (drained && y.insts.size() > 0) begin
        fe_inst_t x;
        x = y.insts[y.insts.size()-1];
        valid = 1'b1;
        rd.kind = RD_BRANCH;
        rd.ftq = '{entry: y.entry, pos: y.pos};
        rd.slot = slot_t'(x.slot);
        rd.taken = x.taken;
        rd.target = XLEN'(gold.pc);
        rd.priv = PRIV_M;
        named = y;
        keep = y.insts.size();
        target = gold.pc;
        youngest_req = 1'b0;
        youngest_count++;
        return;
      end
    end

    foreach (blocks[b]) begin
      if (!blocks[b].aligned) return;
      // A waiting interrupt after the youngest retired block lets only a started block finish
      if (irq_after_req && blocks[b].executed == 0) return;
      while (blocks[b].executed < blocks[b].insts.size()) begin
        fe_inst_t x;
        bit       taken;
        pc_t      next;
        bit       mret;
        x = blocks[b].insts[blocks[b].executed];
        if (x.ready + RESOLVE > cycle + 1 || n >= BE_WIDTH) return;
        n++;
        rd.ftq  = '{entry: blocks[b].entry, pos: blocks[b].pos};
        rd.slot = slot_t'(x.slot);
        rd.priv = PRIV_M;
        named   = blocks[b];

        // Interrupt before this instruction, or a trap into the tagged-table gadget
        if ((irq_req || tage_req) && !gold.in_handler) begin
          pc_t vector;
          if (x.pc != gold.pc)
            fail($sformatf("executing %h, committed path is at %h", x.pc, gold.pc));
          vector = irq_req ? VECTOR_PC : tage_target;
          valid = 1'b1;
          rd.kind = RD_TRAP;
          rd.target = XLEN'(vector);
          keep = blocks[b].executed;
          target = vector;
          gold.trap(vector);
          if (irq_req) irq_count++;
          else tage_visits++;
          if (irq_req) irq_req = 1'b0;
          else tage_req = 1'b0;
          return;
        end

        if (x.pc != gold.pc) begin
          fail($sformatf(
               "block %0d slot %0d delivers %h, committed path is at %h",
               blocks[b].entry,
               x.slot,
               x.pc,
               gold.pc
               ));
          // Resynchronise so one fault does not cascade
          valid = 1'b1;
          rd.kind = RD_TRAP;
          rd.target = XLEN'(gold.pc);
          keep = blocks[b].executed;
          target = gold.pc;
          return;
        end
        if (!gold.step(taken, next, mret)) begin
          fail($sformatf("committed path left the program at %h", x.pc));
          return;
        end
        blocks[b].executed++;
        keep = blocks[b].executed;

        if (mret) begin
          valid = 1'b1;
          rd.kind = RD_TRAP_RET;
          rd.target = XLEN'(next);
          blocks[b].insts[keep-1].taken = 1'b0;
          blocks[b].insts[keep-1].ras = RAS_NONE;
          target = next;
          trap_ret_count++;
          return;
        end
        if (x.pred_next != next || inject_req) begin
          valid = 1'b1;
          rd.kind = RD_BRANCH;
          rd.taken = taken;
          rd.target = XLEN'(next);
          blocks[b].insts[keep-1].taken = taken;
          blocks[b].insts[keep-1].pred_next = next;
          blocks[b].insts[keep-1].ras = taken ? x.actual_ras : RAS_NONE;
          target = next;
          if (x.pred_next != next && x.stype == SLOT_RET) be_ret_redirects++;
          if (x.pred_next != next && x.stype == SLOT_ICALL) be_icall_redirects++;
          inject_req = 1'b0;
          return;
        end
      end
    end
  endtask

  longint last_stall_cycle;
  function automatic bit ftq_stall_seen();
    return cycle - last_stall_cycle < 4;
  endfunction

  // Align: slot contents, misfetch checks and the instructions handed on
  task automatic do_align(output bit valid, output int_redirect_t rd, output blk_rec blk,
                          output align_actual_t actual, output int keep, output pc_t target,
                          output bit has_dec, output dec_pending_t dec);
    ftq_pred_t                    pred;
    int                           last_slot;
    int                           nslots;
    pc_t                          half;
    bit                           mismatch;
    bit                           done;
    bit                           use_carry;
    int                           long_slot;
    prog_inst_t                   inst;
    int                           last_complete;
    pc_t                          after_last;
    logic       [FTQ_ENTRY_W-1:0] prev_idx;
    valid = 1'b0;
    has_dec = 1'b0;
    rd = '0;
    actual = '0;
    blk = null;
    keep = 0;

    foreach (blocks[i]) begin
      if (!blocks[i].aligned) begin
        blk = blocks[i];
        break;
      end
    end
    prev_idx = rd_idx_prev;
    rd_idx_prev = align_rd_idx[0].entry;
    if (blk == null) return;

    // Hold the read index for two cycles, so a registered read port has answered too
    align_rd_idx[0] <= '{entry: blk.entry, pos: 1'b0};
    align_rd_idx[1] <= '{entry: blk.entry, pos: 1'b1};
    if (blk.fetched + FETCH_LAT > cycle || blk.need_write || prev_idx != blk.entry ||
        align_rd_idx[blk.pos].entry != blk.entry || !align_rd[blk.pos].valid ||
        align_rd[blk.pos].start != blk.start) begin
      blk = null;
      return;
    end
    pred = align_rd[blk.pos];
    blk.pred = pred;
    blk.next_pc = pred.next;
    nslots = int'(pred.nslots);
    last_slot = pred.exit_valid ? int'(pred.exit_slot) : nslots - 1;
    if (nslots != int'(lk_pred_model::block_slots(blk.start)))
      fail($sformatf("block %h read with %0d slots", blk.start, nslots));
    if (chain_known && blk.start != last_next_pc)
      fail($sformatf(
           "block %h in entry %0d does not follow the previous block (next %h)",
           blk.start,
           blk.entry,
           last_next_pc
           ));

    actual.valid = 1'b1;
    actual.ftq   = '{entry: blk.entry, pos: blk.pos};
    for (int s = 0; s <= last_slot; s++) actual.known[s] = 1'b1;
    for (int s = 0; s < SLOTS; s++) actual.types[s] = SLOT_NONE;

    if (prev_exit_call && prog.decode(blk.start).stype == SLOT_RET) callret_pairs++;

    use_carry = carry_valid && carry_inst.pc + 2 == blk.start;
    carry_valid = 1'b0;
    half = use_carry ? blk.start + 2 : blk.start;
    mismatch = 1'b0;
    done = 1'b0;
    long_slot = -1;
    last_complete = -1;
    after_last = blk.start + pc_t'(2 * nslots);
    while (!done) begin
      int       ls;
      int       first;
      fe_inst_t fe;
      if (use_carry) begin
        inst = carry_inst;
        use_carry = 1'b0;
        ls = 0;
        first = 0;
        straddles++;
      end else begin
        if (int'((half - blk.start) >> 1) > last_slot) break;
        inst = prog.decode(half);
        first = int'((half - blk.start) >> 1);
        ls = first + inst.len - 1;
      end
      half = inst.pc + pc_t'(2 * inst.len);

      // Instruction running past the cut
      if (ls > last_slot) begin
        if (!pred.exit_valid) begin
          carry_valid = 1'b1;
          carry_inst  = inst;
          after_last  = inst.pc;
          for (int s = first; s <= last_slot; s++) if (is_cond(pred.types[s])) mismatch = 1'b1;
        end else begin
          valid = 1'b1;
          rd.slot = slot_t'(last_slot);
          rd.refetch = 1'b1;
          rd.clear_slots = 2'(inst.len);
          rd.target = inst.pc;
          target = inst.pc;
          refetch_count++;
          if (inst.pc == blk.start) false_first++;
        end
        break;
      end

      // First halves of a 32-bit instruction hold no transfer
      for (int s = first; s < ls; s++) if (is_cond(pred.types[s])) mismatch = 1'b1;
      actual.types[ls]   = inst.stype;
      actual.offsets[ls] = inst.target[LINE_OFF_W-1:1];
      if (inst.stype inside {SLOT_CALL, SLOT_JUMP, SLOT_COND_LONG}) long_slot = ls;

      fe.pc = inst.pc;
      fe.len = inst.len;
      fe.slot = ls;
      fe.kind = inst.kind;
      fe.stype = inst.stype;
      fe.actual_ras = inst.ras;
      fe.taken = 1'b0;
      fe.pred_next = inst.pc + pc_t'(2 * inst.len);
      fe.ras = RAS_NONE;
      fe.ready = cycle + 1;

      if (pred.exit_valid && ls == last_slot) begin
        // The predicted exit
        if (inst.stype == SLOT_NONE) begin
          valid = 1'b1;
          rd.slot = slot_t'(ls);
          rd.refetch = 1'b1;
          rd.clear_slots = 2'(inst.len);
          rd.target = inst.pc;
          target = inst.pc;
          refetch_count++;
          if (inst.pc == blk.start || (inst.pc + 2 == blk.start && inst.len == 2)) false_first++;
          break;
        end
        fe.taken = 1'b1;
        fe.pred_next = pred.next;
        fe.ras = pred.ras_op;
        if (inst.ras != pred.ras_op || mismatch) begin
          valid = 1'b1;
          rd.slot = slot_t'(ls);
          rd.taken = 1'b1;
          rd.ras_op = inst.ras;
          rd.target = pred.next;
          target = pred.next;
          fe.ras = inst.ras;
        end
        blk.insts.push_back(fe);
        if (inst.kind inside {K_JAL, K_COND} && inst.target != pred.next) begin
          has_dec = 1'b1;
          dec.blk = blk;
          dec.idx = blk.insts.size() - 1;
          dec.target = inst.target;
          dec.ras = inst.ras;
          dec.due = cycle + 1 + DEC_LAT;
        end
        done = 1'b1;
      end else begin
        if (inst.kind == K_JAL) begin
          // Unpredicted direct jump
          fe.taken = 1'b1;
          fe.pred_next = inst.target;
          fe.ras = inst.ras;
          blk.insts.push_back(fe);
          valid = 1'b1;
          rd.slot = slot_t'(ls);
          rd.taken = 1'b1;
          rd.ras_op = inst.ras;
          rd.target = inst.target;
          target = inst.target;
          for (int s = ls + 1; s < SLOTS; s++) actual.known[s] = 1'b0;
          done = 1'b1;
        end else begin
          if (is_cond(pred.types[ls]) != (inst.kind == K_COND)) mismatch = 1'b1;
          blk.insts.push_back(fe);
          last_complete = ls;
        end
      end
    end

    // Conditionals differ in a block that falls through: cut after its last whole instruction
    if (!valid && mismatch && !pred.exit_valid && last_complete >= 0) begin
      valid = 1'b1;
      rd.slot = slot_t'(last_complete);
      rd.taken = 1'b0;
      rd.target = after_last;
      target = after_last;
      carry_valid = 1'b0;
    end

    if (long_slot >= 0) begin
      prog_inst_t l;
      l = prog.decode(blk.insts[0].pc);
      foreach (blk.insts[i]) begin
        if (blk.insts[i].slot == long_slot) l = prog.decode(blk.insts[i].pc);
      end
      actual.long_valid  = 1'b1;
      actual.long_target = l.target;
      actual.long_slot   = slot_t'(long_slot);
    end

    rd.valid = valid;
    rd.ftq = '{entry: blk.entry, pos: blk.pos};
    keep = blk.insts.size();
    if (!valid) blk.next_pc = pred.next;
  endtask

  // One cycle of the fetch side and the back end
  task automatic step();
    bit            be_valid;
    be_redirect_t  be_rd;
    blk_rec        be_blk;
    int            be_keep;
    pc_t           be_target;
    bit            dec_valid;
    dec_pending_t  dec;
    bit            al_valid;
    int_redirect_t al_rd;
    blk_rec        al_blk;
    align_actual_t al_actual;
    int            al_keep;
    pc_t           al_target;
    bit            al_has_dec;
    dec_pending_t  al_dec;
    int_redirect_t dec_rd;

    observe();
    if (ftq_stall) last_stall_cycle = cycle;

    // Retire, then the back end, decode and align for the next cycle. While two sources in one
    // cycle are wanted the back end runs only every eighth cycle, so it has a ready instruction
    // to redirect on when align redirects.
    do_retire();
    be_valid = 1'b0;
    if (!double_req || cycle % 8 == 0) do_back_end(be_valid, be_rd, be_blk, be_keep, be_target);

    dec_valid = 1'b0;
    dec_rd = '0;
    if (dec_queue.size() > 0 && dec_queue[0].due <= cycle + 1) begin
      dec = dec_queue.pop_front();
      dec_valid = 1'b1;
      dec_rd.valid = 1'b1;
      dec_rd.ftq = '{entry: dec.blk.entry, pos: dec.blk.pos};
      dec_rd.slot = slot_t'(dec.blk.insts[dec.idx].slot);
      dec_rd.taken = 1'b1;
      dec_rd.ras_op = dec.ras;
      dec_rd.target = dec.target;
    end

    do_align(al_valid, al_rd, al_blk, al_actual, al_keep, al_target, al_has_dec, al_dec);

    // Two sources in one cycle on request
    if (double_req && al_valid && !be_valid && !dec_valid) begin
      inject_req = 1'b1;
      do_back_end(be_valid, be_rd, be_blk, be_keep, be_target);
      inject_req = 1'b0;
      if (be_valid) begin
        double_req = 1'b0;
      end
    end
    if (int'(be_valid) + int'(dec_valid) + int'(al_valid) > 1) double_count++;

    // Drive this cycle's redirects
    be_redirect_valid <= be_valid;
    be_redirect <= be_rd;
    dec_redirect <= dec_rd;
    align_redirect <= al_rd;
    align_actual[0] <= al_actual;
    align_actual[1] <= '0;

    // The winner's effect
    drv_any = be_valid || dec_valid || al_valid;
    if (al_blk != null && !be_valid && !dec_valid) begin
      al_blk.aligned = 1'b1;
      al_blk.sent = al_actual;
      al_blk.lookup = written_pred[al_blk.entry][al_blk.pos];
      al_blk.lookup_valid = written_pred[al_blk.entry][al_blk.pos].valid &&
          written_pred[al_blk.entry][al_blk.pos].start == al_blk.start;
      if (!al_blk.lookup_valid)
        fail($sformatf("no FTQ write seen for block %h in entry %0d", al_blk.start, al_blk.entry));
      prev_exit_call = al_blk.insts.size() > 0 && al_blk.insts[al_blk.insts.size()-1].ras == RAS_PUSH;
      al_blk.entry_state = tail_state;
      tail_state = al_blk.after();
      last_next_pc = al_blk.next_pc;
      chain_known = 1'b1;
      if (al_has_dec) dec_queue.push_back(al_dec);
    end else if (al_blk != null) begin
      al_blk.insts.delete();
    end
    if (be_valid) begin
      drv_src  = SRC_BE;
      drv_ftq  = be_rd.ftq;
      drv_slot = be_rd.slot;
      apply_redirect(be_blk, be_keep, be_target, int'(be_rd.slot),
                     be_rd.kind == RD_BRANCH || be_rd.kind == RD_TRAP_RET ||
                         (be_rd.kind == RD_TRAP && be_rd.after),
                     be_rd.taken);
    end else if (dec_valid) begin
      blk_rec b;
      b = dec.blk;
      drv_src = SRC_DEC;
      drv_ftq = dec_rd.ftq;
      drv_slot = dec_rd.slot;
      b.insts[dec.idx].taken = 1'b1;
      b.insts[dec.idx].pred_next = dec.target;
      b.insts[dec.idx].ras = dec.ras;
      apply_redirect(b, dec.idx + 1, dec.target, int'(dec_rd.slot), 1'b1, 1'b1);
    end else if (al_valid) begin
      drv_src  = SRC_ALIGN;
      drv_ftq  = al_rd.ftq;
      drv_slot = al_rd.slot;
      apply_redirect(al_blk, al_keep, al_target, int'(al_rd.slot), !al_rd.refetch, al_rd.taken);
    end

    // Fetch backpressure, CSR writes
    fetch_ready <= ($urandom_range(0, 99) >= fetch_stall_pct);
    probe_ready <= ($urandom_range(0, 3) != 0);
    csr_valid <= csr_req;
    csr.addr <= CSR_FECTL;
    csr.data <= csr_data;
    csr_req = 1'b0;

    if (cycle - last_retire_cycle > RETIRE_TIMEOUT && !retire_hold) begin
      fail($sformatf("no block retired for %0d cycles", RETIRE_TIMEOUT));
      dump_state();
      last_retire_cycle = cycle;
    end
  endtask

  function automatic void dump_state();
    $display("  restart expected %0b at %h, next entry %0d, golden pc %h, fetch req %0b/%0d",
             restart_expected, restart_pc, next_entry, gold.pc, fetch_req.valid, fetch_req.entry);
    foreach (blocks[i]) begin
      if (i < 6)
        $display(
            "  block seq %0d entry %0d start %h aligned %0b wait %0b insts %0d executed %0d",
            blocks[i].seq,
            blocks[i].entry,
            blocks[i].start,
            blocks[i].aligned,
            blocks[i].need_write,
            blocks[i].insts.size(),
            blocks[i].executed
        );
    end
    $display("  align read %0b %h", align_rd[0].valid, align_rd[0].start);
  endfunction

  // Inputs idle
  task automatic drive_idle();
    be_redirect_valid <= 1'b0;
    be_redirect <= '0;
    dec_redirect <= '0;
    align_redirect <= '0;
    align_actual <= '0;
    align_rd_idx <= '0;
    retire_valid <= 1'b0;
    retire_ftq <= '0;
    csr_valid <= 1'b0;
    csr <= '0;
    fetch_ready <= 1'b0;
    probe_ready <= 1'b0;
  endtask

  initial
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (!rst_n || releasing) begin
        harness_reset();
        drive_idle();
        last_retire_cycle = cycle;
        if (rst_n && releasing && reset_redirect_req) begin
          // Takes effect in the first cycle after reset, the second with rst_n high
          be_redirect_valid <= 1'b1;
          be_redirect <= '{
              kind: RD_TRAP,
              ftq: '0,
              slot: '0,
              taken: 1'b0,
              after: 1'b0,
              target: XLEN'(MAIN_PC),
              priv: PRIV_M,
              sfence: '0
          };
          drv_any = 1'b1;
          drv_src = SRC_BE;
          drv_ftq = '0;
          drv_slot = '0;
          restart_pc = MAIN_PC;
          hc_start = MAIN_PC;
          gold.reset(MAIN_PC);
          reset_redirect_req = 1'b0;
          reset_redirects++;
        end
      end else begin
        step();
      end
    end

  // Directed cases
  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_until_retired(int n, int limit);
    int start;
    start = retired_blocks;
    for (int i = 0; i < limit && retired_blocks < start + n; i++) @(posedge clk);
    if (retired_blocks < start + n)
      fail($sformatf("fewer than %0d blocks retired in %0d cycles", n, limit));
  endtask

  // The harness sees releasing in the last cycle of reset and in the first cycle with rst_n
  // high, in which the cluster is still in reset
  task automatic do_reset();
    rst_n <= 1'b0;
    run_cycles(RESET_CYCLES - 1);
    releasing <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    releasing <= 1'b0;
    resets_done++;
  endtask

  task automatic case_random_traffic(int n);
    fetch_stall_pct = 20;
    retire_skip_pct = 30;
    run_cycles(n);
  endtask

  task automatic case_l0_off_and_on();
    int hits;
    int over;
    hits = l0_hits;
    over = overrides;
    csr_data = 64'h2;
    csr_req = 1'b1;
    inject_req = 1'b1;
    run_cycles(1500);
    csr_data = 64'h0;
    csr_req = 1'b1;
    inject_req = 1'b1;
    run_cycles(1500);
    if (l0_hits == hits) fail("no L0 hit after the L0 was turned back on");
    if (overrides == over) fail("no override seen");
  endtask

  // With fectl bit 2 set no pair may carry a second block once the pairs in flight are gone
  task automatic case_dual_off();
    int pairs;
    int fills;
    csr_data = 64'h4;
    csr_req = 1'b1;
    inject_req = 1'b1;
    run_cycles(20);
    pairs = pair_writes;
    fills = u_pred_mon.fills;
    run_cycles(1500);
    if (pair_writes != pairs)
      fail($sformatf("%0d pairs written with dual-block off", pair_writes - pairs));
    if (u_pred_mon.fills != fills) fail("fill with dual-block off");
    csr_data = 64'h0;
    csr_req = 1'b1;
    inject_req = 1'b1;
    run_cycles(500);
  endtask

  task automatic case_pred_off();
    csr_data = 64'h1;
    csr_req = 1'b1;
    inject_req = 1'b1;
    run_cycles(1500);
    csr_data = 64'h0;
    csr_req = 1'b1;
    inject_req = 1'b1;
    run_cycles(500);
  endtask

  task automatic case_redirects();
    repeat (20) begin
      run_cycles($urandom_range(20, 60));
      inject_req = 1'b1;
    end
    repeat (20) begin
      run_cycles($urandom_range(20, 60));
      double_req = 1'b1;
    end
    run_cycles(200);
    for (int i = 0; i < 20000 && double_count == 0; i++) begin
      double_req = 1'b1;
      @(posedge clk);
    end
    double_req = 1'b0;
  endtask

  task automatic case_update_queue_burst();
    repeat (4) begin
      retire_hold = 1'b1;
      run_cycles(120);
      retire_hold = 1'b0;
      retire_skip_pct = 0;
      retire_bursts++;
      run_cycles(300);
    end
    retire_skip_pct = 30;
  endtask

  // After a reset the target-array writes allocate into empty sets, where the lowest invalid
  // way takes them all, so a burst of retires released against running lookups gives
  // back-to-back writes into one way's buffer
  task automatic case_update_buffers();
    repeat (4) begin
      do_reset();
      run_cycles(WALK_WAIT + 100);
      retire_hold = 1'b1;
      run_cycles(200);
      retire_hold = 1'b0;
      retire_skip_pct = 0;
      retire_bursts++;
      run_cycles(300);
    end
    retire_skip_pct = 30;
  endtask

  task automatic case_ftq_full();
    int count;
    // Redirect at the youngest block of a full FTQ, then a second one before anything retires
    retire_hold = 1'b1;
    fetch_stall_pct = 0;
    count = youngest_count;
    run_cycles(200);
    youngest_req = 1'b1;
    for (int i = 0; i < 400 && youngest_req; i++) @(posedge clk);
    run_cycles(100);
    youngest_req = 1'b1;
    for (int i = 0; i < 400 && youngest_req; i++) @(posedge clk);
    run_cycles(100);
    youngest_req = 1'b0;
    retire_hold = 1'b0;
    fetch_stall_pct = 20;
    wait_until_retired(50, 3000);
    if (youngest_count < count + 2)
      fail("fewer than two redirects at the youngest block of a full FTQ");
  endtask

  task automatic case_interrupts();
    repeat (5) begin
      run_cycles($urandom_range(100, 300));
      irq_req = 1'b1;
    end
    repeat (5) begin
      run_cycles($urandom_range(100, 300));
      retire_skip_pct = 0;
      irq_after_req   = 1'b1;
      for (int i = 0; i < 500 && irq_after_req; i++) @(posedge clk);
      if (irq_after_req) fail("interrupt after the youngest retired block never sent");
      irq_after_req = 1'b0;
    end
    retire_skip_pct = 30;
    run_cycles(500);
  endtask

  task automatic case_reset_mid_traffic();
    run_cycles($urandom_range(50, 400));
    do_reset();
    run_cycles(WALK_WAIT + 800);
    reset_redirect_req = 1'b1;
    run_cycles($urandom_range(50, 400));
    do_reset();
    run_cycles(WALK_WAIT + 1500);
  endtask

  // One trip through a gadget, entered by a trap at its target after a random gap
  task automatic visit_gadget(pc_t target, string what);
    int waited;
    run_cycles($urandom_range(50, 200));
    tage_target = target;
    tage_req = 1'b1;
    waited = 0;
    while ((tage_req || gold.in_handler) && waited < TAGE_VISIT_MAX) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TAGE_VISIT_MAX) fail({what, " visit did not return"});
    tage_req = 1'b0;
  endtask

  // Traps into the tagged-table gadget. Each visit runs one copy TAGE_ROUNDS times and returns
  // by mret. The first copy's visits make its T4 entries useful, then the second copy's late
  // branch misses below T4 and finds them in the way, so T4 ages. Every tagged table must
  // provide, allocate and merge a slot into an entry holding the tag.
  task automatic case_tagged_tables(int visits);
    int unsigned provided[TAGE_TABLES];
    int unsigned allocs  [TAGE_TABLES];
    int unsigned merges  [TAGE_TABLES];
    int unsigned aged    [TAGE_TABLES];
    int unsigned u_up    [TAGE_TABLES];
    for (int t = 0; t < TAGE_TABLES; t++) begin
      provided[t] = u_pred_mon.model.tage_provided[t];
      allocs[t]   = u_pred_mon.model.tage_allocs[t];
      merges[t]   = u_pred_mon.model.tage_merges[t];
      aged[t]     = u_pred_mon.model.tage_aged[t];
      u_up[t]     = u_pred_mon.model.tage_u_up[t];
    end
    for (int v = 0; v < visits; v++)
      visit_gadget((v < visits / 2) ? TAGE_PC : TAGE_X_PC, "tagged-table gadget");
    for (int t = 0; t < TAGE_TABLES; t++) begin
      provided[t] = u_pred_mon.model.tage_provided[t] - provided[t];
      allocs[t]   = u_pred_mon.model.tage_allocs[t] - allocs[t];
      merges[t]   = u_pred_mon.model.tage_merges[t] - merges[t];
      u_up[t]     = u_pred_mon.model.tage_u_up[t] - u_up[t];
      aged[t]     = u_pred_mon.model.tage_aged[t] - aged[t];
      $display("[tb_pred] gadget T%0d: provided %0d, allocated %0d, merged %0d, u up %0d, aged %0d",
               t + 1, provided[t], allocs[t], merges[t], u_up[t], aged[t]);
      if (provided[t] == 0 || allocs[t] == 0 || merges[t] == 0)
        fail($sformatf("gadget left T%0d without a provided slot, allocation or merge", t + 1));
    end
    if (aged[TAGE_TABLES-1] == 0) fail("gadget never aged u in T4");
  endtask

  // With +TAGE_AGING the aging gadget runs twice, and u must age in each of T1 to T3
  task automatic case_aging();
    int unsigned aged[TAGE_TABLES];
    for (int t = 0; t < TAGE_TABLES; t++) aged[t] = u_pred_mon.model.tage_aged[t];
    for (int v = 0; v < AGE_VISITS; v++) visit_gadget(AGE_PC, "aging gadget");
    for (int t = 0; t < TAGE_TABLES; t++) begin
      aged[t] = u_pred_mon.model.tage_aged[t] - aged[t];
      $display("[tb_pred] aging gadget T%0d: aged %0d", t + 1, aged[t]);
      if (t < TAGE_TABLES - 1 && aged[t] == 0)
        fail($sformatf("aging gadget never aged u in T%0d", t + 1));
    end
  endtask

  int unsigned mon_compared;
  int unsigned mon_mismatched;
  int unsigned room_taken;
  int unsigned room_refused;
  int unsigned room_errors;

  initial begin
    upd_trace = $test$plusargs("UPD_TRACE");
    prog = new();
    gen = new(prog);
    gen.build();
    gold = new(prog);
    $display("[tb_pred] program of %0d instructions", prog.insts.size());
    cycle = 0;
    next_seq = 0;
    errors = 0;
    pair_writes = 0;
    pos1_redirects = 0;
    pos1_retires = 0;
    misselect_events = 0;
    second_expected = 0;
    second_writes = 0;
    second_checks = 0;
    handover_empty = 0;
    handover_empty_slots = 0;
    sel_expected = 0;
    sel_writes = 0;
    sel_checks = 0;
    fetch_stall_pct = 20;
    retire_skip_pct = 30;
    retire_hold = 1'b0;
    be_freeze = 1'b0;
    irq_req = 1'b0;
    tage_req = 1'b0;
    tage_target = TAGE_PC;
    tage_visits = 0;
    irq_after_req = 1'b0;
    inject_req = 1'b0;
    double_req = 1'b0;
    youngest_req = 1'b0;
    csr_req = 1'b0;
    csr_data = '0;
    reset_redirect_req = 1'b0;
    releasing = 1'b0;
    satp_sv39 = 1'b0;
    rd_idx_prev = '0;
    last_stall_cycle = -100;
    rst_n = 1'b0;
    drive_idle();
    run_cycles(RESET_CYCLES);
    rst_n <= 1'b1;
    run_cycles(WALK_WAIT);

    case_random_traffic(6000);
    case_tagged_tables(TAGE_VISITS);
    if ($test$plusargs("TAGE_AGING")) case_aging();
    case_l0_off_and_on();
    case_redirects();
    case_update_queue_burst();
    case_update_buffers();
    case_ftq_full();
    case_interrupts();
    case_pred_off();
    case_dual_off();
    case_random_traffic(3000);
    case_reset_mid_traffic();
    case_random_traffic(2000);

    // Final checks
    u_pred_mon.report(mon_compared, mon_mismatched);
    u_upd_room.report(room_taken, room_refused, room_errors);
    $display("[tb_pred] %0d cycles, %0d blocks retired, %0d history checks", cycle, retired_blocks,
             hist_checks);
    $display("[tb_pred] redirects: back end %0d, decode %0d, align %0d, two or more at once %0d",
             src_count[SRC_BE], src_count[SRC_DEC], src_count[SRC_ALIGN], double_count);
    $display("[tb_pred] refetch %0d (first instruction %0d), back-end ret %0d icall %0d",
             refetch_count, false_first, be_ret_redirects, be_icall_redirects);
    $display("[tb_pred] interrupts %0d, after retired %0d, mret %0d, straddles %0d", irq_count,
             irq_after_count, trap_ret_count, straddles);
    $display(
        "[tb_pred] L0 hits %0d, overrides %0d, FTQ stall cycles %0d, youngest %0d, restart waits %0d",
        l0_hits, overrides, stall_cycles, youngest_count, restart_waits);
    $display("[tb_pred] resets %0d with redirect in first cycle %0d, retire bursts %0d",
             resets_done, reset_redirects, retire_bursts);
    $display("[tb_pred] call then return blocks %0d, probes %0d", callret_pairs, probes);
    $display(
        "[tb_pred] update checks: %0d cycles, direction %0d, target %0d, indirect %0d; blocks: %0d quiet, %0d with a required update, %0d due with no direction miss (%0d written), %0d still queued",
        upd_cycles, upd_dir_checks, upd_btb_checks, upd_ind_checks, upd_quiet_blocks, upd_required,
        upd_weak, upd_weak_written, upd_queue.size());
    $display(
        "[tb_pred] L0 writes checked %0d, pairs checked %0d, pairs written with two blocks %0d, misselect events %0d, position 1 named by %0d redirects and %0d retires",
        u_pred_mon.l0_checks, u_pred_mon.pairs, pair_writes, misselect_events, pos1_redirects,
        pos1_retires);
    if (mon_compared < MIN_COMPARES) fail($sformatf("only %0d blocks compared", mon_compared));
    if (hist_checks < MIN_HIST_CHECKS) fail($sformatf("only %0d history checks", hist_checks));
    if (retired_blocks < MIN_RETIRED) fail($sformatf("only %0d blocks retired", retired_blocks));
    if (upd_dir_checks < MIN_DIR_CHECKS)
      fail($sformatf("only %0d direction updates checked", upd_dir_checks));
    if (upd_btb_checks < MIN_BTB_CHECKS)
      fail($sformatf("only %0d target-array updates checked", upd_btb_checks));
    if (upd_ind_checks < MIN_IND_CHECKS)
      fail($sformatf("only %0d indirect updates checked", upd_ind_checks));
    if (upd_quiet_blocks < MIN_QUIET_BLOCKS)
      fail($sformatf("only %0d blocks checked for no update", upd_quiet_blocks));
    if (u_pred_mon.dir_issue_checks < MIN_DIR_CHECKS)
      fail($sformatf(
           "only %0d direction updates checked against their lookup", u_pred_mon.dir_issue_checks));
    if (u_pred_mon.fold_checks < MIN_HIST_CHECKS / 2)
      fail($sformatf("only %0d restart folds checked", u_pred_mon.fold_checks));
    if (u_pred_mon.l0_checks < MIN_L0_CHECKS)
      fail($sformatf("only %0d L0 writes checked", u_pred_mon.l0_checks));
    $display(
        "[tb_pred] pair writes of the update queue: second-block targets %0d expected, %0d written, %0d matched; select replacements %0d expected, %0d written, %0d matched",
        second_expected, second_writes, second_checks, sel_expected, sel_writes, sel_checks);
    $display(
        "[tb_pred] retired blocks with nslots 0 passed over %0d, blocks that delivered nothing with nslots above 0 %0d",
        handover_empty, handover_empty_slots);
    foreach (second_queue[i])
    if (second_queue[i].required && cycle - second_queue[i].retired > RETIRE_TIMEOUT)
      fail($sformatf(
           "second-block target %h of block %h never written",
           second_queue[i].target,
           second_queue[i].start
           ));
    foreach (sel_queue[i])
    if (sel_queue[i].required && cycle - sel_queue[i].retired > RETIRE_TIMEOUT)
      fail($sformatf(
           "select replacement %0d/%0d never written",
           sel_queue[i].wr.key.table_id,
           sel_queue[i].wr.key.row
           ));
    if (pair_writes < MIN_PAIRS)
      fail($sformatf("only %0d pairs written with two blocks", pair_writes));
    if (u_pred_mon.misselects == 0) fail("no misselect");
    if (pos1_redirects == 0) fail("no redirect named position 1");
    if (pos1_retires == 0) fail("no retire named position 1");
    if (u_pred_mon.fills == 0) fail("no fill");
    if (u_pred_mon.indirect_ends == 0) fail("no pair ended after an indirect exit");
    if (u_pred_mon.fills_after_indirect == 0) fail("no fill left out after an indirect exit");
    if (second_checks == 0) fail("no second-block target write checked");
    if (sel_checks == 0) fail("no select replacement checked");
    if (src_count[SRC_BE] == 0 || src_count[SRC_DEC] == 0 || src_count[SRC_ALIGN] == 0)
      fail("a redirect source never won");
    if (double_count == 0) fail("no cycle with two redirect sources");
    if (false_first == 0) fail("no false exit in a first instruction");
    if (be_ret_redirects == 0) fail("no mispredicted return");
    if (be_icall_redirects == 0) fail("no mispredicted indirect call");
    if (irq_after_count == 0) fail("no interrupt after the youngest retired block");
    if (straddles == 0) fail("no instruction straddling two blocks");
    if (callret_pairs == 0) fail("no return block right after a call block");
    if (probes == 0) fail("no prefetch probe");
    if (room_taken == 0 || room_refused == 0)
      fail($sformatf(
           "room rule judged %0d updates taken by right and %0d cycles refused by right, needs both",
           room_taken,
           room_refused
           ));
    if (errors == 0 && mon_mismatched == 0 && u_pred_mon.l0_mismatches == 0 && room_errors == 0)
      $display("[tb_pred] PASS");
    else
      $display(
          "[tb_pred] FAIL: %0d testbench errors, %0d model mismatches, %0d L0 write mismatches, %0d room rule breaks",
          errors,
          mon_mismatched,
          u_pred_mon.l0_mismatches,
          room_errors
      );
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * MAX_CYCLES);
    $error("[tb_pred] watchdog: %0d cycles", MAX_CYCLES);
    $finish;
  end

endmodule
