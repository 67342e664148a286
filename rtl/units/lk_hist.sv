// Predictor control: redirect arbitration, restart, the P0 source mux and the
// P1/P2 pipeline registers, the reset walk and the front-end control register.
// A redirect is arbitrated and starts fetch in the cycle it arrives, and the
// predictor restarts one cycle later on the history recovered by lk_hist_ghist,
// with the second block that lk_bp_sel reads from the restart select entry.
// Each pair carries two history states, which lag the predicted stream by two
// blocks. Retired blocks go to the update queue in lk_hist_updq.
module lk_hist
  import lk_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [XLEN-1:0] i_boot_pc,

    // Redirect sources and arbitration
    input  logic          i_be_redirect_valid,
    input  be_redirect_t  i_be_redirect,
    input  int_redirect_t i_dec_redirect,
    input  int_redirect_t i_align_redirect,
    output redirect_t     o_redirect,
    output restart_t      o_restart,
    output restart_rd_t   o_restart_read,
    output priv_e         o_priv,
    input  logic          i_satp_sv39,
    input  logic          i_csr_valid,
    input  csr_write_t    i_csr,

    // Predictor pipeline
    output p0_lookup_t        o_p0,
    output hist_snap_t  [1:0] o_p0_snap,
    output p0_lookup_t        o_p1,
    output p0_lookup_t        o_p2,
    output hist_snap_t  [1:0] o_p2_snap,
    output l0_result_t        o_p2_claim,
    output logic              o_l0_enable,
    output logic              o_pred_enable,
    output logic              o_dual_enable,
    output logic              o_prefetch_enable,
    input  l0_result_t        i_l0,
    input  p2_correct_t       i_p2_correct,
    input  pred_block_t [1:0] i_p2_pred,
    input  logic              i_sel_hold,
    input  restart_c2_t       i_restart_c2,

    // FTQ
    input  logic                i_ftq_stall,
    input  logic                i_ftq_restart_ok,
    input  ftq_idx_t            i_ftq_wr_idx,
    input  ftq_recover_t        i_ftq_rd,
    input  retire_block_t [1:0] i_retire,
    output logic                o_retire_ready,

    // Table updates and reset walk
    output dir_update_t        o_dir_upd,
    output btb_update_t        o_btb_upd,
    output ind_update_t        o_ind_upd,
    input  logic               i_dir_room,
    input  logic               i_btb_room,
    input  logic               i_ind_room,
    output sel_write_t         o_sel_upd,
    output walk_t              o_walk,
    output ras_recover_t       o_ras_recover,
    output ras_bad_t           o_ras_bad_restart,
    output ras_commit_t  [1:0] o_ras_commit,

    // Events
    output logic o_ev_redirect_be,
    output logic o_ev_redirect_dec,
    output logic o_ev_redirect_align
);


  import lk_hist_pkg::*;

  typedef struct packed {
    logic            valid;
    pc_t             pc;
    ftq_idx_t        ftq;
    logic [1:0]      clear_slots;
    logic            bad;
    logic [XLEN-1:0] bad_pc;
    logic [4:0]      bad_cause;
  } held_restart_t;

  // Reset register
  logic                            rst_n_r;

  // Control registers
  priv_e                           priv_r;
  logic           [           3:0] fectl_r;
  logic                            walk_r;
  logic           [WALK_ROW_W-1:0] walk_row_r;
  logic                            boot_sample_r;
  held_restart_t                   held_r;
  hist_redirect_t                  recover_r;

  // Pipeline registers
  logic                            restart_p0_r;
  pc_t                             restart_pc_r;
  logic           [           1:0] restart_clear_r;
  p0_lookup_t                      hold_r;
  hist_state_t    [           1:0] hold_state_r;
  p0_lookup_t                      p1_r;
  hist_state_t    [           1:0] p1_state_r;
  p0_lookup_t                      p2_r;
  hist_state_t    [           1:0] p2_state_r;
  hist_state_t    [           1:0] p2_before_r;
  l0_result_t                      claim_r;

  // Arbitration
  logic                            be_valid;
  logic                            dec_valid;
  logic                            align_valid;
  redirect_t                       winner;
  int_redirect_t                   internal;
  logic                            sv39_now;
  logic                            sv39_mode;
  logic                            canonical;
  held_restart_t                   direct;
  logic                            direct_valid;

  // P0
  p0_lookup_t                      candidate;
  hist_state_t    [           1:0] candidate_state;
  logic                            from_restart;
  logic                            from_l0;
  logic                            stall;
  logic                            issue;
  logic                            correct;
  logic                            l0_hit;
  logic           [           1:0] dual_mask;
  logic                            correct_single;
  pc_t                             l0_from;
  logic           [ SEL_IDX_W-1:0] l0_from_fold;
  logic           [ SEL_IDX_W-1:0] l0_from_path;
  dir_link_t      [           1:0] p1_link;
  dir_link_t                       l0_from_link;
  logic                            l0_ready;
  p0_lookup_t                      restart_lookup;
  p0_lookup_t                      correct_lookup;
  p0_lookup_t                      l0_lookup;
  hist_state_t    [           1:0] correct_state;
  hist_state_t    [           1:0] correct_single_state;
  hist_state_t    [           1:0] l0_state;
  sel_key_t       [           1:0] lookup_keys;
  logic                            held_read;
  sel_key_t                        direct_key;

  // History and updates
  hist_state_t                     restart_state;
  hist_state_t    [           1:0] p1_before;
  hist_upd_t                       p1_pred_upd;
  logic                            window_full;
  logic                            p2_write;
  logic                            upd_hold;
  logic                            upd_block;
  logic                            pair_lookup;
  logic                            retired;
  ftq_idx_t                        retired_idx;
  logic                            bad_write_r;
  ftq_idx_t                        bad_idx_r;
  logic                            unused_internal;

  // The unit's registers are reset from this register, and reset gates no stage valid,
  // redirect valid or table enable. Only it and open_r below load the reset input.
  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // The retire handshake is closed by open_r, which is low in exactly the cycles in which
  // rst_n_r is low
  logic open_r;
  logic retire_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else open_r <= 1'b1;
  end

  assign o_retire_ready = open_r && retire_ready;

  // Source arbitration: back end, then decode, then align
  assign be_valid = i_be_redirect_valid;
  assign dec_valid = i_dec_redirect.valid;
  assign align_valid = i_align_redirect.valid;
  assign internal = dec_valid ? i_dec_redirect : i_align_redirect;
  assign unused_internal = ^{internal.valid, i_p2_correct.misselect};

  always_comb begin
    winner = '0;
    if (be_valid) begin
      winner.valid       = 1'b1;
      winner.src         = SRC_BE;
      winner.kind        = i_be_redirect.kind;
      winner.ftq         = i_be_redirect.ftq;
      winner.slot        = i_be_redirect.slot;
      winner.taken       = i_be_redirect.taken;
      winner.after       = i_be_redirect.after;
      winner.refetch     = 1'b0;
      winner.clear_slots = '0;
      winner.ras_op      = RAS_NONE;
      winner.target      = i_be_redirect.target;
      winner.priv        = i_be_redirect.priv;
      winner.sfence      = i_be_redirect.sfence;
    end else if (dec_valid || align_valid) begin
      winner.valid       = 1'b1;
      winner.src         = dec_valid ? SRC_DEC : SRC_ALIGN;
      winner.kind        = RD_BRANCH;
      winner.ftq         = internal.ftq;
      winner.slot        = internal.slot;
      winner.taken       = internal.taken;
      winner.after       = 1'b0;
      winner.refetch     = internal.refetch;
      winner.clear_slots = internal.clear_slots;
      winner.ras_op      = internal.ras_op;
      winner.target      = XLEN'(internal.target);
      winner.priv        = priv_r;
      winner.sfence      = '0;
    end
  end

  assign o_redirect = winner;
  assign o_ev_redirect_be = be_valid;
  assign o_ev_redirect_dec = dec_valid && !be_valid;
  assign o_ev_redirect_align = align_valid && !dec_valid && !be_valid;

  // Canonical check of a back-end target, with a satp write in the same cycle seen
  assign sv39_now = (i_csr_valid && (i_csr.addr == CSR_SATP)) ? (i_csr.data[63:60] == 4'd8) :
      i_satp_sv39;
  assign sv39_mode = sv39_now && (winner.priv != PRIV_M);
  assign canonical = sv39_mode ? ((&winner.target[XLEN-1:VADDR_W-1]) ||
                                  !(|winner.target[XLEN-1:VADDR_W-1])) :
      !(|winner.target[XLEN-1:VADDR_W]);

  always_comb begin
    direct.valid       = winner.valid;
    direct.pc          = winner.target[PC_W-1:0];
    direct.ftq.entry   = winner.ftq.entry + FTQ_ENTRY_W'(1);
    direct.ftq.pos     = 1'b0;
    direct.clear_slots = winner.clear_slots;
    direct.bad         = (winner.src == SRC_BE) && !canonical;
    direct.bad_pc      = winner.target;
    direct.bad_cause   = sv39_mode ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS;
  end

  // Restart: at once when an entry is free for it, else once one frees. During
  // the walk a back-end redirect only replaces the boot restart.
  assign direct_valid = winner.valid && !walk_r;

  always_comb begin
    o_restart = '0;
    if (!walk_r && i_ftq_restart_ok) begin
      if (direct_valid) begin
        o_restart.valid     = 1'b1;
        o_restart.pc        = direct.pc;
        o_restart.ftq       = direct.ftq;
        o_restart.bad       = direct.bad;
        o_restart.bad_pc    = direct.bad_pc;
        o_restart.bad_cause = direct.bad_cause;
      end else if (held_r.valid && !winner.valid) begin
        o_restart.valid     = 1'b1;
        o_restart.pc        = held_r.pc;
        o_restart.ftq       = held_r.ftq;
        o_restart.bad       = held_r.bad;
        o_restart.bad_pc    = held_r.bad_pc;
        o_restart.bad_cause = held_r.bad_cause;
      end
    end
  end

  // The restart select entry is read for every redirect, whether its restart
  // goes at once or waits for an entry, so the read does not wait on the FTQ
  // and canonical checks. A held restart reads it again when it goes.
  always_comb begin
    o_restart_read.valid = direct_valid || (o_restart.valid && !o_restart.bad);
    o_restart_read.pc    = direct_valid ? direct.pc : held_r.pc;
  end

  // Read keys. No lookup goes with a redirect, so the redirect's restart key is picked last, after
  // the held restart's key and the lookup's finished keys. Its key is formed from each source's
  // target before arbitration.
  assign held_read = !walk_r && i_ftq_restart_ok && held_r.valid && !held_r.bad;

  always_comb begin
    if (be_valid) direct_key = restart_key_of(i_be_redirect.target[22:2]);
    else direct_key = restart_key_of(internal.target[22:2]);
    o_restart_read.key = lookup_keys;
    if (direct_valid) o_restart_read.key[0] = direct_key;
    else if (held_read) o_restart_read.key[0] = restart_key_of(held_r.pc[22:2]);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      held_r           <= '0;
      held_r.valid     <= 1'b1;
      held_r.pc        <= i_boot_pc[PC_W-1:0];
      held_r.bad       <= |i_boot_pc[XLEN-1:VADDR_W];
      held_r.bad_pc    <= i_boot_pc;
      held_r.bad_cause <= CAUSE_FETCH_ACCESS;
      boot_sample_r    <= 1'b1;
    end else begin
      boot_sample_r <= 1'b0;
      if (walk_r && be_valid) begin
        held_r.pc        <= direct.pc;
        held_r.bad       <= direct.bad;
        held_r.bad_pc    <= direct.bad_pc;
        held_r.bad_cause <= direct.bad_cause;
      end else if (walk_r && boot_sample_r) begin
        held_r.pc     <= i_boot_pc[PC_W-1:0];
        held_r.bad    <= |i_boot_pc[XLEN-1:VADDR_W];
        held_r.bad_pc <= i_boot_pc;
      end else if (direct_valid && !i_ftq_restart_ok) begin
        held_r <= direct;
      end else if (o_restart.valid) begin
        held_r.valid <= 1'b0;
      end
    end
  end

  // Privilege and front-end control
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      priv_r  <= PRIV_M;
      fectl_r <= '0;
    end else begin
      if (be_valid) priv_r <= i_be_redirect.priv;
      if (i_csr_valid && (i_csr.addr == CSR_FECTL)) fectl_r <= i_csr.data[3:0];
    end
  end

  assign o_priv            = priv_r;
  assign o_pred_enable     = !fectl_r[FECTL_PRED_OFF];
  assign o_l0_enable       = !fectl_r[FECTL_L0_OFF];
  assign o_dual_enable     = !fectl_r[FECTL_DUAL_OFF];
  assign o_prefetch_enable = !fectl_r[FECTL_PREFETCH_OFF];

  // Reset walk over every table row
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      walk_r     <= 1'b1;
      walk_row_r <= '0;
    end else if (walk_r) begin
      walk_row_r <= walk_row_r + WALK_ROW_W'(1);
      if (walk_row_r == WALK_ROW_W'(WALK_ROWS - 1)) walk_r <= 1'b0;
    end
  end

  // The walk row stays at 0 through reset, so the tables see row 0 written while
  // the unit is in reset and again in the first cycle after it
  assign o_walk.valid = walk_r;
  assign o_walk.row   = walk_row_r;

  // Redirect registered for recovery
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      recover_r <= '0;
    end else begin
      recover_r.valid       <= winner.valid && !walk_r;
      recover_r.src         <= winner.src;
      recover_r.kind        <= winner.kind;
      recover_r.ftq         <= winner.ftq;
      recover_r.slot        <= winner.slot;
      recover_r.taken       <= winner.taken;
      recover_r.after       <= winner.after;
      recover_r.refetch     <= winner.refetch;
      recover_r.ras_op      <= winner.ras_op;
      recover_r.target_bits <= path_bits_of(winner.target[16:1]);
    end
  end

  // P0 source mux: restart, P2 correction, L0 hit, held lookup
  assign correct = i_p2_correct.valid && p2_r.valid;
  assign l0_hit = i_l0.hit && p1_r.valid && !winner.valid && o_l0_enable;
  assign dual_mask = {o_dual_enable, 1'b1};

  // The L0 pair is predicted from the last block of the pair in P1
  assign l0_from = p1_r.blk_valid[1] ? p1_r.start[1] : p1_r.start[0];
  assign l0_from_fold = p1_r.blk_valid[1] ?
      p1_state_r[1].snap.fold_idx[SEL_HIST_FOLD][SEL_IDX_W-1:0] :
      p1_state_r[0].snap.fold_idx[SEL_HIST_FOLD][SEL_IDX_W-1:0];
  assign l0_from_path = p1_r.blk_valid[1] ? p1_state_r[1].snap.phist[SEL_IDX_W-1:0] :
      p1_state_r[0].snap.phist[SEL_IDX_W-1:0];
  assign p1_link = pair_links_of(
      p1_r.pred_valid,
      p1_r.pred_upd,
      p1_r.sel_upd,
      p1_state_r[0].snap.ptr[SLOT_CNT_W-1:0],
      p1_state_r[1].snap.ptr[SLOT_CNT_W-1:0]
  );
  assign l0_from_link = p1_r.blk_valid[1] ? p1_link[1] : p1_link[0];

  // A correction follows B1 alone when P2 writes B1 alone (a misselect, or a
  // pair that held only B1)
  assign correct_single = !i_p2_pred[1].valid;

  // Pair of each source. The states of a pair that follows one block Z are those before the
  // block before Z and before Z; after two blocks, those before each of the two.
  always_comb begin
    restart_lookup = '0;
    restart_lookup.valid = 1'b1;
    restart_lookup.blk_valid = {i_restart_c2.valid, 1'b1};
    restart_lookup.start[0] = restart_pc_r;
    restart_lookup.start[1] = i_restart_c2.start;
    restart_lookup.clear_slots[0] = restart_clear_r;
    restart_lookup.sel_key = restart_key_of(restart_pc_r[22:2]);
    restart_lookup.sel_upd = i_restart_c2.valid ? i_restart_c2.upd : '0;

    correct_lookup = '0;
    correct_lookup.valid = 1'b1;
    correct_lookup.blk_valid = i_p2_correct.blk_valid & dual_mask;
    correct_lookup.start = i_p2_correct.start;
    correct_lookup.pred_valid = 1'b1;
    correct_lookup.pred_start = i_p2_correct.pred_start;
    correct_lookup.pred_upd = i_p2_correct.pred_upd;
    correct_lookup.sel_key = i_p2_correct.sel_key;
    correct_lookup.sel_upd = i_p2_correct.sel_upd;

    l0_lookup = '0;
    l0_lookup.valid = 1'b1;
    l0_lookup.blk_valid = i_l0.pair.blk_valid & dual_mask;
    l0_lookup.start = i_l0.pair.start;
    l0_lookup.pred_valid = 1'b1;
    l0_lookup.pred_start = l0_from;
    l0_lookup.pred_upd = i_l0.pair.upd[0];
    l0_lookup.sel_key = sel_key_of(l0_from[22:2], l0_from_fold, l0_from_path, l0_from_link);
    l0_lookup.sel_upd = i_l0.pair.upd[1];
  end

  assign correct_state = correct_single ? correct_single_state : p2_before_r;
  assign correct_single_state = {p2_before_r[0], p2_state_r[1]};
  assign l0_state = p1_r.blk_valid[1] ? p1_before : {p1_before[0], p1_state_r[1]};

  // Source mux
  always_comb begin
    candidate       = '0;
    candidate_state = hold_state_r;
    from_restart    = 1'b0;
    from_l0         = 1'b0;
    if (restart_p0_r) begin
      candidate       = restart_lookup;
      candidate_state = {restart_state, restart_state};
      from_restart    = 1'b1;
    end else if (correct) begin
      candidate       = correct_lookup;
      candidate_state = correct_state;
    end else if (l0_hit) begin
      candidate       = l0_lookup;
      candidate_state = l0_state;
      from_l0         = 1'b1;
    end else if (hold_r.valid) begin
      // The dual-block bit applies to a held lookup as it goes
      candidate           = hold_r;
      candidate.blk_valid = hold_r.blk_valid & dual_mask;
    end
  end

  // Select keys of each source's blocks, formed before the source mux so that the late selects
  // only pick finished keys. A correction's states wait for the P2 check, so its keys are formed
  // for both.
  localparam int SOURCES = 5;

  p0_lookup_t  [SOURCES-1:0]      source_lookup;
  hist_state_t [SOURCES-1:0][1:0] source_state;
  sel_key_t    [SOURCES-1:0][1:0] source_keys;

  assign source_lookup = {hold_r, l0_lookup, correct_lookup, correct_lookup, restart_lookup};
  assign source_state = {
    hold_state_r, l0_state, p2_before_r, correct_single_state, {restart_state, restart_state}
  };

  for (genvar s = 0; s < SOURCES; s++) begin : g_source_key
    dir_link_t [1:0] link;

    assign link = pair_links_of(
        source_lookup[s].pred_valid,
        source_lookup[s].pred_upd,
        source_lookup[s].sel_upd,
        source_state[s][0].snap.ptr[SLOT_CNT_W-1:0],
        source_state[s][1].snap.ptr[SLOT_CNT_W-1:0]
    );

    for (genvar k = 0; k < 2; k++) begin : g_block
      assign source_keys[s][k] = sel_key_of(
          source_lookup[s].start[k][22:2],
          source_state[s][k].snap.fold_idx[SEL_HIST_FOLD][SEL_IDX_W-1:0],
          source_state[s][k].snap.phist[SEL_IDX_W-1:0],
          link[k]
      );
    end
  end

  // A redirect stops the lookup, so the L0 key is picked without it
  assign l0_ready = i_l0.hit && p1_r.valid && o_l0_enable;

  always_comb begin
    if (restart_p0_r) lookup_keys = source_keys[0];
    else if (correct) lookup_keys = correct_single ? source_keys[1] : source_keys[2];
    else if (l0_ready) lookup_keys = source_keys[3];
    else lookup_keys = source_keys[4];
  end

  // Only the restart lookup may go while the FTQ or history window is short, so
  // that a redirect always finds its entry and cannot wait on retirement. The
  // select tables hold lookups while their write buffer drains.
  assign stall = walk_r || i_ftq_stall || window_full || upd_hold || i_sel_hold;
  assign issue = candidate.valid && !winner.valid && (from_restart || !stall);

  always_comb begin
    o_p0       = candidate;
    o_p0.valid = issue;
    for (int k = 0; k < 2; k++) o_p0_snap[k] = candidate_state[k].snap;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      restart_p0_r <= 1'b0;
      hold_r       <= '0;
      p1_r         <= '0;
      p2_r         <= '0;
      claim_r      <= '0;
    end else begin
      restart_p0_r <= o_restart.valid && !o_restart.bad;
      hold_r       <= '0;
      if (candidate.valid && !issue && !winner.valid) hold_r <= candidate;
      p1_r <= '0;
      if (issue) p1_r <= candidate;
      p2_r    <= '0;
      claim_r <= '0;
      if (p1_r.valid && !correct && !winner.valid) begin
        p2_r                   <= p1_r;
        claim_r.hit            <= from_l0;
        claim_r.pair           <= i_l0.pair;
        claim_r.pair.blk_valid <= i_l0.pair.blk_valid & dual_mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_restart.valid) begin
      restart_pc_r    <= o_restart.pc;
      restart_clear_r <= direct_valid ? direct.clear_slots : held_r.clear_slots;
    end
    if (candidate.valid && !issue) hold_state_r <= candidate_state;
    if (issue) p1_state_r <= candidate_state;
    if (p1_r.valid) begin
      p2_state_r  <= p1_state_r;
      p2_before_r <= p1_before;
    end
  end

  // The stage valids are reset, so reset is kept off these outputs. Gating them
  // with i_rst_n made a path from the reset input through every predictor unit.
  // A winning redirect drops the pair in P1 at p2_r, not at o_p1, which keeps the
  // redirect off the P1 register enables of lk_btb and lk_bp_sel. Their copies of a
  // dropped pair are never read, because no pair follows it into P2.
  always_comb begin
    o_p1       = p1_r;
    o_p2       = p2_r;
    o_p2.valid = p2_r.valid && !winner.valid;
  end

  always_comb begin
    for (int k = 0; k < 2; k++) o_p2_snap[k] = p2_state_r[k].snap;
  end

  assign o_p2_claim = claim_r;

  // History, recovery entries and stack recovery
  assign p2_write   = o_p2.valid && i_p2_pred[0].valid;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      bad_write_r <= 1'b0;
      bad_idx_r   <= '0;
    end else begin
      bad_write_r <= o_restart.valid && o_restart.bad;
      bad_idx_r   <= o_restart.ftq;
    end
  end

  assign o_ras_bad_restart.valid = bad_write_r;
  assign o_ras_bad_restart.ftq = bad_idx_r;

  // A restart pair claims no update before its block
  assign p1_pred_upd = p1_r.pred_valid ? p1_r.pred_upd : '0;

  lk_hist_ghist u_ghist (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_rec_read     (direct_valid),
      .i_rec_read_idx (winner.ftq),
      .i_recover      (recover_r),
      .i_ftq_rd       (i_ftq_rd),
      .o_ras_recover  (o_ras_recover),
      .o_restart_state(restart_state),
      .i_p1_base      (p1_state_r[1]),
      .i_p1_pred_upd  (p1_pred_upd),
      .i_p1_pred_bits (path_bits_of(p1_r.start[0][16:1])),
      .i_p1_sel_upd   (p1_r.sel_upd),
      .i_p1_sel_bits  (path_bits_of(p1_r.start[1][16:1])),
      .o_p1_first     (p1_before[0]),
      .o_p1_second    (p1_before[1]),
      .i_p2_valid     (p2_write),
      .i_p2_pred      (i_p2_pred),
      .i_p2_before    (p2_before_r),
      .i_wr_idx       (i_ftq_wr_idx),
      .i_bad_write    (bad_write_r),
      .i_bad_idx      (bad_idx_r),
      .i_retired      (retired),
      .i_retired_idx  (retired_idx),
      .o_window_full  (window_full)
  );

  // Update queue: an update reads through the second block's RAM copy. The
  // restart pair keeps it out whether or not it has a second block, so that
  // no update waits on the restart select read.
  assign upd_block = walk_r;

  // The pair bit of o_p0 is formed again beside the source mux, with the P2 correction's valid
  // and second-block bits picked last, because they arrive late and the table update valids wait
  // on this bit
  logic pair_open;
  logic other_pair;

  assign pair_open = !winner.valid && !stall;
  assign other_pair = (l0_hit ? i_l0.pair.blk_valid[1] : (hold_r.valid && hold_r.blk_valid[1])) &&
      o_dual_enable;
  assign pair_lookup = (restart_p0_r && !winner.valid) ||
      (pair_open && (correct ? (i_p2_correct.blk_valid[1] && o_dual_enable) : other_pair));

  // Entries whose first block is a restart block, which indexes with no block before it
  logic [FTQ_ENTRIES-1:0] restart_entry_r;
  logic [            1:0] retire_first;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      restart_entry_r <= '0;
    end else if (p2_write) begin
      restart_entry_r[i_ftq_wr_idx.entry] <= !p2_r.pred_valid;
    end else if (bad_write_r) begin
      restart_entry_r[bad_idx_r.entry] <= 1'b1;
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      retire_first[k] = restart_entry_r[i_retire[k].ftq.entry] && !i_retire[k].ftq.pos;
    end
  end

  lk_hist_updq u_updq (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_retire      (i_retire),
      .i_first       (retire_first),
      .o_retire_ready(retire_ready),
      .o_retired     (retired),
      .o_retired_idx (retired_idx),
      .o_ras_commit  (o_ras_commit),
      .i_block       (upd_block),
      .i_pair_lookup (pair_lookup),
      .i_dir_room    (i_dir_room),
      .i_btb_room    (i_btb_room),
      .i_ind_room    (i_ind_room),
      .i_sel_hold    (i_sel_hold),
      .o_hold        (upd_hold),
      .o_dir_upd     (o_dir_upd),
      .o_btb_upd     (o_btb_upd),
      .o_ind_upd     (o_ind_upd),
      .o_sel_upd     (o_sel_upd)
  );

`ifndef SYNTHESIS
  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  a_walk_no_lookup :
  assert property (@(posedge i_clk) disable iff (checks_off) walk_r |-> !o_p0.valid)
  else $error("lk_hist: lookup during the reset walk");

  a_update_hold :
  assert property (@(posedge i_clk) disable iff (checks_off) upd_hold && o_p0.valid |-> from_restart)
  else $error("lk_hist: lookup while the update queue holds lookups");

  a_sel_hold :
  assert property (@(posedge i_clk) disable iff (checks_off)
      i_sel_hold && o_p0.valid |-> from_restart)
  else $error("lk_hist: lookup while the select tables hold");

  a_restart_lookup_goes :
  assert property (@(posedge i_clk) disable iff (checks_off)
      (restart_p0_r && !winner.valid) |-> o_p0.valid)
  else $error("lk_hist: restart lookup did not issue");

  a_restart_pipeline_empty :
  assert property (@(posedge i_clk) disable iff (checks_off)
      restart_p0_r |-> !(p1_r.valid || p2_r.valid || hold_r.valid))
  else $error("lk_hist: restart lookup with older lookups in flight");

  a_l0_hold_exclusive :
  assert property (@(posedge i_clk) disable iff (checks_off) !(p1_r.valid && hold_r.valid))
  else $error("lk_hist: held lookup and a block in P1 at once");

  a_restart_has_entry :
  assert property (@(posedge i_clk) disable iff (checks_off) o_restart.valid |-> i_ftq_restart_ok)
  else $error("lk_hist: restart without a free FTQ entry");

  a_dual_off_single :
  assert property (@(posedge i_clk) disable iff (checks_off)
      (o_p0.valid && !o_dual_enable) |-> !o_p0.blk_valid[1])
  else $error("lk_hist: second block looked up with the dual-block mode off");

  a_restart_pair :
  assert property (@(posedge i_clk) disable iff (checks_off)
      from_restart |-> o_p0.blk_valid[0] && !o_p0.pred_valid && (o_p0.start[0] == restart_pc_r))
  else $error("lk_hist: restart pair without the restart block first");

  a_restart_read :
  assert property (@(posedge i_clk) disable iff (checks_off)
      (o_restart.valid && !o_restart.bad) |-> o_restart_read.valid && (o_restart_read.pc == o_restart.pc))
  else $error("lk_hist: restart without its restart select read");

  a_first_block_valid :
  assert property (@(posedge i_clk) disable iff (checks_off) o_p0.valid |-> o_p0.blk_valid[0])
  else $error("lk_hist: lookup without a first block");

  a_no_lookup_in_reset :
  assert property (@(posedge i_clk) !rst_n_r ##1 !rst_n_r |->
      !o_p0.valid && !o_p1.valid && !o_p2.valid)
  else $error("lk_hist: predictor stage valid while reset is held");

  a_pair_lookup :
  assert property (@(posedge i_clk) disable iff (checks_off)
      pair_lookup == (o_p0.valid && (o_p0.blk_valid[1] || from_restart)))
  else $error("lk_hist: pair bit of the update queue differs from the lookup's");

  a_p2_write_when_valid :
  assert property (@(posedge i_clk) disable iff (checks_off) i_p2_pred[0].valid |-> o_p2.valid)
  else $error("lk_hist: P2 prediction without a block in P2");
`endif

endmodule
