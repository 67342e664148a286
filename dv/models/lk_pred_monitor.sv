// Checks every pair in P2 and every block written into the FTQ against the predictor reference model
module lk_pred_monitor
  import lk_pkg::*;
  import lk_pred_model::*;
#(
    parameter int PRINT_MAX = 5
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  pred_block_t [          1:0] i_p2_pred,
    input  ftq_idx_t                    i_wr_idx,
    input  p0_lookup_t                  i_p2,
    input  hist_snap_t  [          1:0] i_p2_snap,
    input  logic                        i_pred_enable,
    input  logic                        i_l0_enable,
    input  logic                        i_dual_enable,
    input  ras_top_t                    i_ras_top,
    input  redirect_t                   i_redirect,
    input  dir_update_t                 i_dir_upd,
    input  btb_update_t                 i_btb_upd,
    input  ind_update_t                 i_ind_upd,
    input  l0_write_t                   i_l0_write,
    input  sel_entry_t  [          1:0] i_sel,
    input  p2_correct_t                 i_correct,
    input  sel_write_t                  i_sel_write,
    input  sel_write_t                  i_sel_upd,
    // Blocks handed to the update queue, in retirement order
    input  retire_block_t [       1:0] i_retire,
    input  logic                        i_retire_ready,
    // Global history of the committed path up to the last back-end redirect, newest bit 0
    input  logic        [GHIST_BUF-1:0] i_commit_ghist,
    input  logic                        i_ftq_stall,
    input  restart_t                    i_restart,
    // A pair that would have misselected, dropped by a back-end or align redirect without trace
    output logic                        o_dropped_be,
    output logic                        o_dropped_align,
    // The misselect P2 makes in this cycle by the model, with its cause
    output logic                        o_misselect,
    output logic                        o_misselect_restart,
    output logic                        o_misselect_history,
    output misselect_cause_e            o_misselect_cause,
    // Running counts of the model's corner events, for the runs that require them
    output int unsigned                 o_zero_sel_fills,
    output int unsigned                 o_ind_over_cond
);

  // An update that starts at t is seen by lookups issued from t+1 on, through the write buffer
  // until it reaches the RAM. A block in P2 at c was looked up at c-2, so it sees updates that
  // started at c-3 or earlier.
  localparam int UPDATE_SEEN_AFTER = 3;

  // A select write at t is seen by lookups issued from t+1, which reach P2 at t+3. An L0 write
  // at t is seen by the L0 read in P1 from t+1, which P2 checks at t+2.
  localparam int SEL_SEEN_AFTER = 3;
  localparam int L0_SEEN_AFTER = 2;

  // Of the global history only the newest bits the longest fold covers matter
  localparam int LAG_SEARCH_MAX = SLOTS + 1;

  // The model keeps the tag it expects beside each write, whether or not the port carries one
  typedef struct {
    longint      cycle;
    sel_write_t  wr;
    sel_writer_t writer;
    model_tag_t  tag;
  } sel_rec_t;

  // Select replacement that a retired block B asks for, keyed by A, the block retired before it,
  // with A's actual history update for the tag
  typedef struct packed {
    sel_key_t  key;
    pc_t       start;
    hist_upd_t upd;
  } repl_expect_t;

  // Once the tables hold the tag, it is the entry's last field. We find it by width so that the
  // model also builds against entries without one, and then check no tag.
  localparam int UNTAGGED_SEL_W = 2 + $bits(sel_code_e) + NEAR_OFF_W + $bits(hist_upd_t) +
      SEL_CONF_W;
  localparam bit DESIGN_SEL_TAG = $bits(sel_entry_t) == UNTAGGED_SEL_W + MODEL_SEL_TAG_W;

  // L0 changes of one cycle: the write P2 tried and the claim P2 checked
  typedef struct {
    longint    cycle;
    l0_write_t wr;
    int        claim_index;
    bit        claim_right;
    bit        claim_used;
  } l0_rec_t;

  typedef struct packed {
    logic [GHIST_BUF-1:0]  ghist;
    logic [PHIST_W-1:0]    phist;
    logic [IPATH_W-1:0]    ipath;
  } raw_hist_t;

  typedef struct {
    longint      cycle;
    dir_update_t dir;
    link_t       dir_link;
    btb_update_t btb;
    ind_update_t ind;
  } update_rec_t;

  // One block written into the FTQ, kept until its direction update or a younger one
  typedef struct {
    longint     seq;
    ftq_idx_t   idx;
    pc_t        start;
    hist_snap_t snap;
    link_t      link;
    dir_pred_t  dir;
  } written_t;

  // Indirect links the lookups used, by start and ipath, for the indirect updates
  typedef logic [PC_W+IPATH_W-1:0] ind_key_t;
  logic        [IND_HASH_W-1:0] ind_links      [ind_key_t][$];
  int unsigned                  ind_upd_checks;
  int unsigned                  ind_upd_errors;

  // Updates wait for cycles without a second-block lookup, so a retired block can sit in the
  // update queue for many blocks while pairs stream past
  localparam int WRITTEN_KEEP = 16384;

  pred_tables        model;
  bit                trace;
  int                print_max;
  int unsigned       pair_kinds           [string];
  written_t          written              [         $];
  longint            write_seq;
  bit                fold_armed;
  longint            fold_armed_cycle;
  int unsigned       fold_checks;
  int unsigned       fold_mismatches;
  int unsigned       dir_issue_checks;
  int unsigned       dir_issue_errors;
  int unsigned       dir_unmatched;
  int unsigned       dir_later_match;
  update_rec_t       pending              [         $];
  longint            cycle;
  logic        [2:0] update_history;
  int unsigned       compares;
  int unsigned       mismatches;
  int unsigned       field_checks;
  int unsigned       next_unknown;
  int unsigned       busy_lookups;
  int unsigned       shared_lookups;
  int unsigned       same_row;
  int unsigned       update_cycles;
  int unsigned       l0_checks;
  int unsigned       l0_mismatches;
  pc_t               recent_start         [         $];
  link_t             block_link           [          2];
  link_t             dir_link_found;
  int unsigned       dir_link_differs;
  int unsigned       link_len_checks;
  hist_upd_t         stream_upd           [         $];
  int unsigned       field_mismatches     [string];

  // Select and L0 writes waiting until lookups can see them
  sel_rec_t          sel_pending          [         $];
  l0_rec_t           l0_pending           [         $];
  logic              l0_enable_p1;
  logic              dual_enable_p1;
  l0_result_t        last_claim;
  int                claim_index;
  bit                claim_right;
  int unsigned       l0_alone;

  // The last block P2 wrote: its L0 key and full prediction, for the pair predicted from it
  bit                last_valid;
  pc_t               last_key;
  pred_block_t       last_blk;
  sel_key_t          last_sel_key;
  int unsigned       fills_confirmed;
  int unsigned       sel_upd_checks;
  int unsigned       sel_upd_errors;
  int unsigned       fill_l0_kept;
  sel_entry_t        last_sel_entry;
  sel_writer_t       last_sel_writer;
  model_tag_t        last_sel_tag;

  // Select tags: the tag of this cycle's P2 write, the replacements retired blocks ask for, and
  // counts of the tag cases and of the tags the design read or wrote otherwise
  model_tag_t        p2_tag;
  repl_expect_t      repl_expected        [         $];
  logic              retired_a_valid;
  retire_block_t     retired_a;
  int unsigned       sel_decays_seen;
  int unsigned       sel_other_exit;
  int unsigned       sel_tag_misses;
  int unsigned       sel_shared_writes;
  int unsigned       sel_tag_checks;
  int unsigned       sel_tag_errors;
  int unsigned       repl_unexplained;
  int unsigned       repl_missed;

  // Writer of this cycle's P2 select write, and the misselects by cause
  sel_writer_t       p2_writer;
  bit                misselect_now;
  bit                misselect_restart_now;
  bit                misselect_history_now;
  int unsigned       misselect_other_history;
  misselect_cause_e  misselect_cause_now;
  int unsigned       misselect_by_cause   [MS_CAUSES];

  // Pairs in P2
  int unsigned       pairs;
  int unsigned       pair_mismatches;
  int unsigned       second_blocks;
  int unsigned       misselects;
  int unsigned       fills;
  int unsigned       overrides;
  int unsigned       sel_checks;
  int unsigned       sel_write_checks;
  int unsigned       correct_checks;
  int unsigned       second_unknown;
  int unsigned       decisions_adopted;
  int unsigned       stray_writes;
  int unsigned       alt_checks;
  int unsigned       indirect_ends;
  int unsigned       fills_after_indirect;
  int unsigned       l0_long_cut;

  // The last restart and its restart select entry as read in the restart cycle. Select writes
  // made in that cycle or later are applied before its pair reaches P2, so the entry they
  // overwrote is kept.
  bit                restart_seen;
  longint            restart_cycle;
  pc_t               restart_pc;
  sel_key_t          restart_key;
  bit                restart_entry_kept;
  sel_entry_t        restart_entry;
  sel_writer_t       restart_writer;
  model_tag_t        restart_tag;
  logic        [1:0] dual_enable_back;
  int unsigned       restart_pairs;
  int unsigned       restart_seconds;
  int unsigned       restart_misselects;
  int unsigned       restart_fills;
  int unsigned       restart_unseen;
  int unsigned       restart_errors;

  // Restart pairs at one target, checked once N restarts in a row there found one code
  bit                settle_on;
  pc_t               settle_pc;
  int                settle_after;
  sel_entry_t        settle_code;
  int                settle_run;
  int unsigned       settle_pairs;
  int unsigned       settle_seconds;
  int unsigned       settle_misselects;
  int unsigned       settle_errors;

  // Pairs predicted from one block, for a directed run's report
  bit                watch_on;
  pc_t               watch_pc;
  int unsigned       watch_pairs;
  int unsigned       watch_seconds;
  int unsigned       watch_misselects;

  // Two-block lag of the lookup history over the predicted stream since the last restart
  raw_hist_t         stream_hist          [         $];
  int                stream_base;
  int                stream_n;
  bit                stream_seeded;
  bit                restart_pending;
  bit                restart_be;
  ftq_idx_t          restart_named;
  raw_hist_t         hist_before          [FTQ_BLOCKS];
  bit                hist_before_valid    [FTQ_BLOCKS];
  int unsigned       lag_checks;
  int unsigned       lag_mismatches;
  int unsigned       lag_unseeded;
  int unsigned       lag_restores;
  int unsigned       lag_restore_fails;

  // The next pair due in P2: the L0's pair in P1 behind the last pair written, or the
  // correction pair P0 took
  bit                ahead_valid;
  longint            ahead_due;
  pc_t               ahead_start          [         2];
  hist_upd_t         ahead_sel_upd;
  hist_upd_t         ahead_pred_upd;
  pc_t               ahead_pred_start;
  ras_top_t          ahead_top;

  // A dropped pair that would have misselected, followed up to the restart block's write
  bit                drop_watch;
  rd_src_e           drop_src;
  ftq_idx_t          drop_named;
  pc_t               drop_target;
  pc_t               drop_start           [         2];
  int unsigned       drop_before          [         6];
  int unsigned       drop_seen;
  int unsigned       drop_would;
  int unsigned       drop_not_in_p2;
  int unsigned       drop_unknown;
  int unsigned       drop_confirmed       [         2];
  int unsigned       drop_cancelled;
  int unsigned       drop_errors;
  logic        [1:0] drop_now;
  int unsigned       ahead_checks;
  logic        [1:0] restart_clear;
  int unsigned       drop_restart_seen;
  int unsigned       restart_judged;
  int unsigned       restart_judge_wrong;
  int unsigned       ahead_wrong;
  int unsigned       ahead_misselects;

  initial begin
    model = new();
    trace = $test$plusargs("PRED_TRACE");
    print_max = PRINT_MAX;
    void'($value$plusargs("PRED_PRINT=%d", print_max));
    cycle = 0;
    update_history = '0;
    compares = 0;
    mismatches = 0;
    field_checks = 0;
    next_unknown = 0;
    busy_lookups = 0;
    shared_lookups = 0;
    same_row = 0;
    update_cycles = 0;
    l0_checks = 0;
    l0_mismatches = 0;
    write_seq = 0;
    fold_armed = 1'b1;
    fold_armed_cycle = 0;
    fold_checks = 0;
    fold_mismatches = 0;
    dir_issue_checks = 0;
    dir_link_differs = 0;
    link_len_checks = 0;
    dir_issue_errors = 0;
    dir_unmatched = 0;
    dir_later_match = 0;
    pairs = 0;
    pair_mismatches = 0;
    second_blocks = 0;
    misselects = 0;
    fills = 0;
    overrides = 0;
    sel_checks = 0;
    sel_write_checks = 0;
    correct_checks = 0;
    second_unknown = 0;
    decisions_adopted = 0;
    stray_writes = 0;
    alt_checks = 0;
    indirect_ends = 0;
    fills_after_indirect = 0;
    l0_long_cut = 0;
    fills_confirmed = 0;
    sel_upd_checks = 0;
    sel_upd_errors = 0;
    fill_l0_kept = 0;
    lag_checks = 0;
    lag_mismatches = 0;
    lag_unseeded = 0;
    lag_restores = 0;
    lag_restore_fails = 0;
    l0_enable_p1 = 1'b0;
    dual_enable_p1 = 1'b0;
    ahead_valid = 1'b0;
    drop_watch = 1'b0;
    drop_seen = 0;
    drop_would = 0;
    drop_not_in_p2 = 0;
    drop_unknown = 0;
    drop_confirmed = '{0, 0};
    drop_cancelled = 0;
    drop_errors = 0;
    ahead_checks = 0;
    restart_clear = '0;
    drop_restart_seen = 0;
    restart_judged = 0;
    restart_judge_wrong = 0;
    ahead_wrong = 0;
    ahead_misselects = 0;
    o_dropped_be = 1'b0;
    o_dropped_align = 1'b0;
    o_misselect = 1'b0;
    o_misselect_restart = 1'b0;
    o_misselect_history = 1'b0;
    misselect_other_history = 0;
    o_misselect_cause = MS_UNNAMED;
    o_zero_sel_fills = 0;
    o_ind_over_cond = 0;
    p2_writer = '0;
    last_sel_writer = '0;
    last_sel_tag = '0;
    p2_tag = '0;
    retired_a_valid = 1'b0;
    retired_a = '0;
    sel_decays_seen = 0;
    sel_other_exit = 0;
    sel_tag_misses = 0;
    sel_shared_writes = 0;
    sel_tag_checks = 0;
    sel_tag_errors = 0;
    repl_unexplained = 0;
    repl_missed = 0;
    foreach (misselect_by_cause[c]) misselect_by_cause[c] = 0;
    last_claim = '0;
    claim_index = -1;
    claim_right = 1'b0;
    l0_alone = 0;
    last_valid = 1'b0;
    ind_upd_checks = 0;
    ind_upd_errors = 0;
    restart_seen = 1'b0;
    restart_entry_kept = 1'b0;
    dual_enable_back = '0;
    restart_pairs = 0;
    restart_seconds = 0;
    restart_misselects = 0;
    restart_fills = 0;
    restart_unseen = 0;
    restart_errors = 0;
    settle_on = $value$plusargs("RESTART_SETTLE_PC=%h", settle_pc);
    settle_after = 2;
    void'($value$plusargs("RESTART_SETTLE=%d", settle_after));
    settle_code = '0;
    settle_run = 0;
    settle_pairs = 0;
    settle_seconds = 0;
    settle_misselects = 0;
    settle_errors = 0;
    watch_on = $value$plusargs("SEL_WATCH_PC=%h", watch_pc);
    watch_pairs = 0;
    watch_seconds = 0;
    watch_misselects = 0;
    stream_reset();
  end

  function automatic int sel_level(bit restart);
    return restart ? MODEL_RESTART_LEVEL : MODEL_SEL_LEVEL;
  endfunction

  // Restart select key: the target's own key with every history bit zero
  function automatic sel_key_t restart_key_of(pc_t start);
    return block_sel_key(start, hist_snap_t'('0), '0);
  endfunction

  // Restart pair as P0 takes it from the restart select entry: B2 only from the fall-through
  // and near codes, formed from the target alone
  function automatic bit restart_second(sel_entry_t entry, pc_t start, logic dual_enable,
                                        output pc_t c2);
    bit known;
    c2 = '0;
    if (!(entry.code inside {SEL_FALL, SEL_PREV, SEL_SAME, SEL_NEXT, SEL_NEXT2})) return 1'b0;
    return select_second(entry, start, dual_enable, 1'b0, '0, 1'b1, '0, c2, known);
  endfunction

  // A restart pair in P2: three cycles after its restart, with the pair its restart select
  // entry gives. Returns that entry and its tag.
  function automatic sel_entry_t check_restart_pair(output sel_writer_t writer,
                                                    output model_tag_t tag);
    sel_entry_t entry;
    sel_key_t   key;
    pc_t        c2;
    bit         second;
    string      diff;
    restart_pairs++;
    key    = restart_key_of(i_p2.start[0]);
    entry  = model.read_sel(key);
    writer = model.read_sel_writer(key);
    tag    = model.read_sel_tag(key);
    diff   = "";
    if (!restart_seen) begin
      restart_unseen++;
    end else begin
      if (cycle != restart_cycle + 3)
        diff = {diff, $sformatf(" written %0d cycles after the restart", cycle - restart_cycle)};
      if (i_p2.start[0] != restart_pc)
        diff = {diff, $sformatf(" start %h, restart at %h", i_p2.start[0], restart_pc)};
      if (restart_entry_kept && key == restart_key) begin
        entry  = restart_entry;
        writer = restart_writer;
        tag    = restart_tag;
      end
    end
    second = restart_second(sel_for_block(entry, tag, i_p2.start[0], '0), i_p2.start[0],
                            dual_enable_back[1], c2);
    if (second) restart_seconds++;
    if (i_p2.blk_valid[1] != second)
      diff = {diff, $sformatf(" second block %0b, model %0b", i_p2.blk_valid[1], second)};
    else if (second && i_p2.start[1] != c2)
      diff = {diff, $sformatf(" second start %h, model %h", i_p2.start[1], c2)};
    if (i_p2.sel_upd != (second ? entry.upd : hist_upd_t'('0))) diff = {diff, " sel_upd"};
    if (i_p2.sel_key != key) diff = {diff, " sel_key"};
    if (i_p2.pred_start != '0 || i_p2.pred_upd != '0) diff = {diff, " pred_start/pred_upd"};
    if (update_history[1]) diff = {diff, " an update started in its P0 cycle"};
    if (diff != "") begin
      restart_errors++;
      pair_error("restart pair", $sformatf(
                 "restart pair (restart entry %0d/%0d %s)", key.table_id, key.row, show_sel(entry)),
                 diff);
    end
    return entry;
  endfunction

  // A restart pair at the watched target. A misselect there fails once the restarts before it
  // found one code settle_after times in a row, which is when the entry has settled.
  function automatic void check_settled(bit misselect, bit second, pred_block_t first);
    sel_entry_t code;
    code = block_sel_code(first);
    settle_pairs++;
    if (second) settle_seconds++;
    if (misselect) begin
      settle_misselects++;
      if (settle_run >= settle_after) begin
        settle_errors++;
        $display(
            "[pred_mon] cycle %0d restart pair at %h misselected after %0d restarts with code %s, now %s",
            cycle, settle_pc, settle_run, show_sel(settle_code), show_sel(code));
        $error("[pred_mon] restart pair at %h misselected after its entry settled", settle_pc);
      end
    end
    if (settle_run > 0 && sel_code_same(code, settle_code)) settle_run++;
    else settle_run = 1;
    settle_code = code;
  endfunction

  // A select write the restart read did not see
  function automatic void keep_restart_entry(sel_write_t wr, longint made);
    if (!wr.valid || !restart_seen || restart_entry_kept) return;
    if (made < restart_cycle || wr.key != restart_key) return;
    restart_entry = model.read_sel(restart_key);
    restart_writer = model.read_sel_writer(restart_key);
    restart_tag = model.read_sel_tag(restart_key);
    restart_entry_kept = 1'b1;
  endfunction

  // Indirect link of the blocks of the pair in P2: the hash of the block before each, none for
  // a restart block
  function automatic logic [IND_HASH_W-1:0] block_ipl(int k);
    if (k == 1) return target_hash(i_p2.start[0]);
    return i_p2.pred_valid ? target_hash(i_p2.pred_start) : '0;
  endfunction

  function automatic void note_ind_link(pc_t start, logic [IPATH_W-1:0] ipath,
                                       logic [IND_HASH_W-1:0] link);
    ind_key_t key;
    key = {start, ipath};
    if (ind_links.exists(key)) begin
      foreach (ind_links[key][i]) if (ind_links[key][i] == link) return;
    end
    ind_links[key].push_back(link);
  endfunction

  // An indirect update must carry the ipath and link of a lookup of its block
  function automatic void check_ind_update(ind_update_t upd);
    ind_key_t key;
    bit       found;
    key   = {upd.start, upd.ipath};
    found = 1'b0;
    if (ind_links.exists(key)) begin
      foreach (ind_links[key][i]) if (ind_links[key][i] == upd.link) found = 1'b1;
    end
    ind_upd_checks++;
    if (!found) begin
      ind_upd_errors++;
      if (ind_upd_errors <= print_max)
        $display("[pred_mon] cycle %0d indirect update of %h, ipath %h link %h, matches no lookup",
                 cycle, upd.start, upd.ipath, upd.link);
      $error("[pred_mon] indirect update of block %h with a path no lookup used", upd.start);
    end
  endfunction

  // Link of the first block of the pair now in P2, predicted from a block whose update is given:
  // the older missing update's length is the step between the pair's snapshots
  function automatic link_t first_block_link(hist_upd_t pred_upd);
    return dir_link(5'(i_p2_snap[1].ptr - i_p2_snap[0].ptr), pred_upd);
  endfunction

  function automatic string show(pred_block_t blk);
    string text;
    text = $sformatf(
        "valid=%0b start=%h nslots=%0d exit=%0b/%0d next=%h upd=%0d/%0b ras=%s hit=%0b way=%0d ind=%0b\n        snap=%h\n",
        blk.valid,
        blk.start,
        blk.nslots,
        blk.exit_valid,
        blk.exit_slot,
        blk.next,
        blk.upd.nt_count,
        blk.upd.taken,
        blk.ras_op.name(),
        blk.btb_hit,
        blk.btb_way,
        blk.ind_hit,
        $bits(
            hist_snap_t
        )'(blk.snap)
    );
    text = {text, "        types="};
    for (int s = 0; s < SLOTS; s++) text = {text, $sformatf("%0d ", blk.types[s])};
    text = {
      text,
      $sformatf(
          "\n        dir taken=%h alt=%h tag_hit=%b u=",
          blk.dir.taken,
          blk.dir.alt_taken,
          blk.dir.tag_hit
      )
    };
    for (int t = TAGE_TABLES - 1; t >= 0; t--) text = {text, $sformatf("%0d", blk.dir.u[t])};
    text = {text, " provider="};
    for (int s = 0; s < SLOTS; s++) text = {text, $sformatf("%0d", blk.dir.provider[s])};
    text = {text, " prov_ctr="};
    for (int s = 0; s < SLOTS; s++) text = {text, $sformatf("%0d", blk.dir.prov_ctr[s])};
    text = {
      text,
      $sformatf(
          "\n        second=%h alt=%0b/%0d/%0b cut=%0d/%0b %h repl=%s",
          blk.second_target,
          blk.alt.valid,
          blk.alt.slot,
          blk.alt.taken,
          blk.alt.cut_upd.nt_count,
          blk.alt.cut_upd.taken,
          blk.alt.cut_next,
          show_sel(
              blk.alt.repl
          )
      ),
      $sformatf(" %h", blk.alt.repl_next)
    };
    return text;
  endfunction

  function automatic string show_sel(sel_entry_t entry);
    return $sformatf(
        "%0b/%0d/%s/%0b/%0d/%0d/%0b",
        entry.valid,
        entry.conf,
        entry.code.name(),
        entry.line,
        entry.offset,
        entry.upd.nt_count,
        entry.upd.taken
    );
  endfunction

  function automatic void split_fields(string text, ref string fields[$]);
    int from;
    from = 1;
    for (int i = 1; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        if (i > from) fields.push_back(text.substr(from, i - 1));
        from = i + 1;
      end
    end
  endfunction

  function automatic void check_block(int k, pred_block_t seen, pred_expect_t want);
    pred_block_t exp;
    string       diff;
    exp  = want.blk;
    diff = "";
    if (seen.start != i_p2.start[k] || !i_p2.valid || !i_p2.blk_valid[k]) diff = {diff, " start"};
    if (seen.nslots != exp.nslots) diff = {diff, " nslots"};
    if (seen.exit_valid != exp.exit_valid) diff = {diff, " exit_valid"};
    if (exp.exit_valid && seen.exit_slot != exp.exit_slot) diff = {diff, " exit_slot"};
    if (want.next_known && seen.next != exp.next) diff = {diff, " next"};
    if (seen.upd != exp.upd) diff = {diff, " upd"};
    if (seen.ras_op != exp.ras_op) diff = {diff, " ras_op"};
    if (seen.types != exp.types) diff = {diff, " types"};
    if (seen.dir.taken != exp.dir.taken) diff = {diff, " dir.taken"};
    if (seen.dir.alt_taken != exp.dir.alt_taken) diff = {diff, " dir.alt_taken"};
    if (seen.dir.provider != exp.dir.provider) diff = {diff, " dir.provider"};
    if (seen.dir.prov_ctr != exp.dir.prov_ctr) diff = {diff, " dir.prov_ctr"};
    if (seen.dir.tag_hit != exp.dir.tag_hit) diff = {diff, " dir.tag_hit"};
    if (seen.dir.u != exp.dir.u) diff = {diff, " dir.u"};
    if (seen.dir.link != block_link[k]) diff = {diff, " dir.link"};
    if (seen.btb_hit != exp.btb_hit) diff = {diff, " btb_hit"};
    if (exp.btb_hit && seen.btb_way != exp.btb_way) diff = {diff, " btb_way"};
    if (seen.ind_hit != exp.ind_hit) diff = {diff, " ind_hit"};
    if (exp.btb_hit && want.second_known && seen.second_target != exp.second_target)
      diff = {diff, " second_target"};
    if (seen.snap != i_p2_snap[k]) diff = {diff, " snap_vs_p2"};
    if (seen.alt.valid != exp.alt.valid) diff = {diff, " alt.valid"};
    if (exp.alt.valid) begin
      if (seen.alt.slot != exp.alt.slot) diff = {diff, " alt.slot"};
      if (seen.alt.taken != exp.alt.taken) diff = {diff, " alt.taken"};
      if (seen.alt.cut_upd != exp.alt.cut_upd) diff = {diff, " alt.cut_upd"};
      if (want.cut_next_known && seen.alt.cut_next != exp.alt.cut_next)
        diff = {diff, " alt.cut_next"};
      if (!sel_code_valid_same(seen.alt.repl, exp.alt.repl)) diff = {diff, " alt.repl"};
      if (want.repl_next_known && seen.alt.repl_next != exp.alt.repl_next)
        diff = {diff, " alt.repl_next"};
      alt_checks++;
    end
    field_checks += 20;
    model.count_providers(exp);
    compares++;
    if (!want.next_known) next_unknown++;
    if (diff != "") begin
      string fields[$];
      mismatches++;
      split_fields(diff, fields);
      foreach (fields[i]) field_mismatches[fields[i]]++;
      if (mismatches <= print_max) begin
        $display("[pred_mon] cycle %0d block %0d mismatch in:%s", cycle, k, diff);
        $display("  seen:   %s", show(seen));
        $display("  model:  %s", show(exp));
        $display("  lookup: clear=%0d pred_enable=%0b phist=%h ras_top=%h %h %h",
                 i_p2.clear_slots[k], i_pred_enable, seen.snap.phist, i_ras_top.top[0],
                 i_ras_top.top[1], i_ras_top.top[2]);
      end
      $error("[pred_mon] prediction of block %h differs from the model", seen.start);
    end
  endfunction

  function automatic void pair_error(string kind, string what, string diff);
    pair_mismatches++;
    pair_kinds[kind]++;
    if (pair_mismatches <= print_max) begin
      $display("[pred_mon] cycle %0d %s mismatch in:%s", cycle, what, diff);
      $display(
          "  pair: valid %0b blk_valid %b start %h %h pred %0b %h upd %0d/%0b key %0d/%0d sel_upd %0d/%0b",
          i_p2.valid, i_p2.blk_valid, i_p2.start[0], i_p2.start[1], i_p2.pred_valid,
          i_p2.pred_start, i_p2.pred_upd.nt_count, i_p2.pred_upd.taken, i_p2.sel_key.table_id,
          i_p2.sel_key.row, i_p2.sel_upd.nt_count, i_p2.sel_upd.taken);
      $display(
          "  seen correct: %0b ms %0b blk_valid %b start %h %h pred %h upd %0d/%0b key %0d/%0d sel_upd %0d/%0b",
          i_correct.valid, i_correct.misselect, i_correct.blk_valid, i_correct.start[0],
          i_correct.start[1], i_correct.pred_start, i_correct.pred_upd.nt_count,
          i_correct.pred_upd.taken, i_correct.sel_key.table_id, i_correct.sel_key.row,
          i_correct.sel_upd.nt_count, i_correct.sel_upd.taken);
      $display("  model claim: hit %0b %b %h %h upd %0d/%0b %0d/%0b", last_claim.hit,
               last_claim.pair.blk_valid, last_claim.pair.start[0], last_claim.pair.start[1],
               last_claim.pair.upd[0].nt_count, last_claim.pair.upd[0].taken,
               last_claim.pair.upd[1].nt_count, last_claim.pair.upd[1].taken);
      $display("  seen select write %0b %0d/%0d %s, L0 write %0b key %h %b %h %h",
               i_sel_write.valid, i_sel_write.key.table_id, i_sel_write.key.row, show_sel(
               i_sel_write.entry), i_l0_write.valid, i_l0_write.key, i_l0_write.pair.blk_valid,
               i_l0_write.pair.start[0], i_l0_write.pair.start[1]);
    end
    $error("[pred_mon] %s differs from the model", what);
  endfunction

  // Correction pair: fields beyond the first block only count with a second block
  function automatic string correct_diff(p2_correct_t seen, p2_correct_t want, bit start1_known);
    string diff;
    diff = "";
    if (seen.valid != want.valid) return " valid";
    if (!want.valid) return "";
    if (seen.misselect != want.misselect) diff = {diff, " misselect"};
    if (seen.blk_valid != want.blk_valid) diff = {diff, " blk_valid"};
    if (seen.start[0] != want.start[0]) diff = {diff, " start[0]"};
    if (want.blk_valid[1] && start1_known && seen.start[1] != want.start[1])
      diff = {diff, " start[1]"};
    if (seen.pred_start != want.pred_start) diff = {diff, " pred_start"};
    if (seen.pred_upd != want.pred_upd) diff = {diff, " pred_upd"};
    if (seen.sel_key != want.sel_key) diff = {diff, " sel_key"};
    if (want.blk_valid[1] && seen.sel_upd != want.sel_upd) diff = {diff, " sel_upd"};
    return diff;
  endfunction

  function automatic string l0_diff(l0_write_t seen, l0_write_t want, bit start1_known);
    string diff;
    diff = "";
    if (seen.valid != want.valid) return " valid";
    if (!want.valid) return "";
    if (seen.key[PC_W-1:1] != want.key[PC_W-1:1]) diff = {diff, " key"};
    if (seen.pair.blk_valid != want.pair.blk_valid) diff = {diff, " blk_valid"};
    if (seen.pair.start[0] != want.pair.start[0]) diff = {diff, " start[0]"};
    if (seen.pair.upd[0] != want.pair.upd[0]) diff = {diff, " upd[0]"};
    if (want.pair.blk_valid[1] && start1_known && seen.pair.start[1] != want.pair.start[1])
      diff = {diff, " start[1]"};
    if (want.pair.blk_valid[1] && seen.pair.upd[1] != want.pair.upd[1]) diff = {diff, " upd[1]"};
    return diff;
  endfunction

  // Entry of a P2 select write, with the tag it leaves in p2_tag
  function automatic sel_entry_t select_write_entry(sel_entry_t code, sel_entry_t read,
                                                    model_tag_t read_tag, model_tag_t tag,
                                                    model_tag_t shared, bit firm, bit fill,
                                                    int level);
    if (sel_foreign(read_tag, tag, shared)) sel_tag_misses++;
    if (sel_confirms(code, read, firm, fill) && read_tag != tag) sel_shared_writes++;
    if (sel_decays(code, read, read_tag, tag, shared, firm, fill)) sel_decays_seen++;
    p2_tag = sel_written_tag(code, read, read_tag, tag, shared, firm, fill);
    return sel_written(code, read, read_tag, tag, shared, firm, fill, level);
  endfunction

  // A valid entry that holds the block's own code for another of its exits gives no second block.
  // The exits are those its slot types allow: a branch at some slot after the conditionals
  // below it, or the fall-through when no unconditional slot comes first.
  function automatic void note_other_exit(sel_entry_t entry, model_tag_t tag, pred_block_t blk);
    hist_upd_t exit_upd;
    if (!entry.valid || sel_tag_serves(tag, blk.start, blk.upd)) return;
    exit_upd = '0;
    for (int s = 0; s < int'(blk.nslots); s++) begin
      if (!is_cond(blk.types[s]) && !is_uncond(blk.types[s])) continue;
      exit_upd.taken = 1'b1;
      if (tag == block_sel_tag(blk.start, exit_upd)) begin
        sel_other_exit++;
        return;
      end
      if (is_uncond(blk.types[s])) return;
      exit_upd.nt_count++;
    end
    exit_upd.taken = 1'b0;
    if (tag == block_sel_tag(blk.start, exit_upd)) sel_other_exit++;
  endfunction

  // Tag that the design read or wrote in an entry
  function automatic model_tag_t design_tag(sel_entry_t entry);
    logic [$bits(sel_entry_t)-1:0] bits;
    bits = entry;
    return bits[MODEL_SEL_TAG_W-1:0];
  endfunction

  function automatic string tag_diff(sel_entry_t seen, model_tag_t want);
    if (!DESIGN_SEL_TAG) return "";
    sel_tag_checks++;
    if (design_tag(seen) == want) return "";
    sel_tag_errors++;
    return $sformatf(" tag %h, model %h", design_tag(seen), want);
  endfunction

  // Actual history update of a retired block: the conditionals among its executed slots (up to
  // and including its exit, or below nslots without one), less a taken exit, and the exit's
  // direction
  function automatic hist_upd_t retired_upd(retire_block_t blk);
    hist_upd_t upd;
    int        last;
    upd  = '0;
    last = blk.exit_valid ? int'(blk.exit_slot) : int'(blk.nslots) - 1;
    for (int s = 0; s <= last; s++) begin
      if (blk.known[s] && is_cond(blk.types[s])) upd.nt_count++;
    end
    upd.taken = blk.exit_valid && blk.exit_taken;
    if (upd.taken && blk.known[blk.exit_slot] && is_cond(blk.types[blk.exit_slot])) upd.nt_count--;
    return upd;
  endfunction

  // Whether B's alternate outcome happened and flipped the counter of its slot, as B's lookup saw
  // it, so that B asks for a select replacement of A
  function automatic bit asks_replacement(retire_block_t b);
    int c;
    if (!b.alt.valid || !b.alt_hit) return 1'b0;
    c = int'(b.alt.slot);
    if (b.pred_dir.provider[c] == '0) return b.pred_dir.prov_ctr[c] == (b.alt.taken ? 3'd1 : 3'd2);
    return b.pred_dir.prov_ctr[c] == (b.alt.taken ? 3'd3 : 3'd4);
  endfunction

  // Blocks handed to the update queue this cycle. A block with no slot is neither A nor B, and
  // the first block after reset has no A.
  function automatic void note_retired();
    for (int k = 0; k < 2; k++) begin
      if (!i_retire_ready || !i_retire[k].valid || i_retire[k].nslots == '0) continue;
      if (retired_a_valid && asks_replacement(i_retire[k]))
        repl_expected.push_back('{
            key: block_sel_key(retired_a.start, retired_a.snap, retired_a.pred_dir.link),
            start: retired_a.start,
            upd: retired_upd(retired_a)
        });
      retired_a = i_retire[k];
      retired_a_valid = 1'b1;
    end
  endfunction

  // Tag of an update-queue select write: that of A and its actual history update, for the oldest
  // retired pair that asked for a write to this key. Pairs it passes over were never written. A
  // write that no retired pair asked for has no tag the model can know, so it fails the run and
  // is kept with tag 0.
  function automatic model_tag_t replacement_tag(sel_write_t wr);
    int           pick;
    repl_expect_t want;
    pick = -1;
    foreach (repl_expected[i]) begin
      if (repl_expected[i].key == wr.key) begin
        pick = i;
        break;
      end
    end
    if (pick < 0) begin
      repl_unexplained++;
      $error("[pred_mon] update-queue select write %0d/%0d, which no retired pair asked for: the model cannot tell its tag",
             wr.key.table_id, wr.key.row);
      return '0;
    end
    for (int i = 0; i < pick; i++) begin
      repl_missed++;
      $error("[pred_mon] select replacement %0d/%0d of block %h never written",
             repl_expected[0].key.table_id, repl_expected[0].key.row, repl_expected[0].start);
      void'(repl_expected.pop_front());
    end
    want = repl_expected.pop_front();
    return block_sel_tag(want.start, want.upd);
  endfunction

  // One pair written from P2 into the FTQ: both blocks, the select entries read for them, the
  // misselect, fill and override decisions with the correction pair, the select write and the
  // L0 write
  function automatic void check_pair();
    pred_expect_t fp           [2];
    sel_entry_t   entry        [2];
    sel_key_t     key          [2];
    pc_t          next         [2];
    ras_top_t     top_after    [2];
    bit           second;
    bit           misselect;
    bit           fill;
    bit           alone;
    bit           override;
    bit           c2_valid;
    bit           c2_known;
    pc_t          c2;
    int           last;
    l0_result_t   claim;
    p2_correct_t  want_correct;
    sel_write_t   want_sel;
    l0_write_t    want_l0;
    string        diff;
    bit           judged;
    bit           known;
    bit           restart;
    sel_entry_t   chose;
    sel_writer_t  chose_writer;
    model_tag_t   chose_tag;
    model_tag_t   tag          [2];
    sel_entry_t   hit          [2];
    model_tag_t   pair_tag;
    model_tag_t   pair_shared;

    pairs++;
    // No pair that went from P0 while fectl bit 2 was set has a second block, whatever its
    // source (restart, correction, L0 hit or a lookup held by a stall)
    if (i_p2.valid && i_p2.blk_valid[1] && !dual_enable_back[1])
      pair_error("dual off", "pair with a second block", " fectl bit 2 was set in its P0 cycle");
    restart = !i_p2.pred_valid;
    // The entry that chose B2 or gave none: X's own, or the restart select entry
    chose_writer = last_sel_writer;
    chose_tag = last_sel_tag;
    if (restart) chose = check_restart_pair(chose_writer, chose_tag);
    else chose = last_sel_entry;
    // Own tag T and shared tag V: X's with its claimed update, or the restart target's with the
    // zero update
    pair_tag = restart ? block_sel_tag(i_p2.start[0], '0) :
        block_sel_tag(i_p2.pred_start, i_p2.pred_upd);
    pair_shared = restart ? shared_sel_tag('0) : shared_sel_tag(i_p2.pred_upd);
    second = i_p2.valid && i_p2.blk_valid[1];
    if (i_p2.pred_valid && (!last_valid || i_p2.pred_start != last_blk.start))
      pair_error("pred_start", "pair's pred_start", $sformatf(
                 " %h, last block written %h", i_p2.pred_start, last_blk.start));
    if (!i_p2.valid || !i_p2.blk_valid[0]) pair_error("pair", "pair in P2", " not valid");
    if (i_p2.pred_valid && last_valid && i_p2.sel_key != last_sel_key)
      pair_error("sel_key", "pair's select key", $sformatf(
                 " %0d/%0d, model %0d/%0d", i_p2.sel_key.table_id, i_p2.sel_key.row,
                 last_sel_key.table_id, last_sel_key.row));

    // Links from the updates the pair claims, none for a restart pair
    block_link[0] = '0;
    if (i_p2.pred_valid) block_link[0] = first_block_link(i_p2.pred_upd);
    block_link[1] = dir_link(upd_len(i_p2.pred_upd), i_p2.sel_upd);

    // Select entries as read in P1
    key[0] = block_sel_key(i_p2.start[0], i_p2_snap[0], block_link[0]);
    key[1] = block_sel_key(i_p2.start[1], i_p2_snap[1], block_link[1]);
    for (int k = 0; k < 2; k++) begin
      entry[k] = model.read_sel(key[k]);
      tag[k] = model.read_sel_tag(key[k]);
      hit[k] = '0;
      if (k == 0 || second) begin
        string tag_seen;
        sel_checks++;
        tag_seen = tag_diff(i_sel[k], tag[k]);
        if (tag_seen != "")
          pair_error($sformatf("o_sel[%0d].tag", k), $sformatf(
                     "select entry %0d/%0d of block %0d", key[k].table_id, key[k].row, k),
                     tag_seen);
        if (!sel_stored_same(i_sel[k], entry[k]))
          pair_error($sformatf("o_sel[%0d]", k), $sformatf(
                     "select entry %0d/%0d of block %0d (%s, model %s)",
                     key[k].table_id,
                     key[k].row,
                     k,
                     show_sel(
                         i_sel[k]
                     ),
                     show_sel(
                         entry[k]
                     )
                     ), " o_sel");
      end
    end

    // B1, and whether B2 was chosen right
    fp[0] = model.lookup(i_p2.start[0], i_p2_snap[0], block_link[0], block_ipl(0),
                         i_p2.clear_slots[0], i_pred_enable, i_ras_top);
    next[0] = fp[0].next_known ? fp[0].blk.next : i_p2_pred[0].next;
    top_after[0] = ras_after(i_ras_top, fp[0].blk.ras_op, return_address(fp[0].blk));
    check_block(0, i_p2_pred[0], fp[0]);
    // Whether an entry matches is known only from the block's own full prediction
    hit[0] = sel_for_block(entry[0], tag[0], i_p2.start[0], fp[0].blk.upd);
    note_other_exit(entry[0], tag[0], fp[0].blk);
    misselect = second && (i_p2.start[1] != next[0] || i_p2.sel_upd != fp[0].blk.upd);
    if (second) second_blocks++;
    if (misselect) begin
      misselects++;
      misselect_cause_now = misselect_cause(chose, chose_writer, restart, i_p2.pred_start,
                                            fp[0].blk);
      misselect_history_now = misselect_cause_now != MS_ALIAS &&
          misselect_cause_now != MS_UNNAMED &&
          other_history(chose_writer, restart ? fp[0].blk.snap : last_blk.snap);
      if (misselect_history_now) misselect_other_history++;
      misselect_now = 1'b1;
      misselect_restart_now = restart;
      misselect_by_cause[misselect_cause_now]++;
      if (misselect_cause_now == MS_UNNAMED && misselect_by_cause[MS_UNNAMED] <= print_max)
        $display(
            "[pred_mon] cycle %0d misselect of %h %h (restart %0b, from %h) with no named cause: entry %s, first block's code %s, writer valid %0b p2 %0b restart %0b from %h first %h",
            cycle, i_p2.start[0], i_p2.start[1], restart, i_p2.pred_start, show_sel(chose),
            show_sel(block_sel_code(fp[0].blk)), chose_writer.valid, chose_writer.from_p2,
            chose_writer.restart, chose_writer.pred_start, chose_writer.first_start);
    end
    if (restart && settle_on && i_p2.start[0] == settle_pc) check_settled(misselect, second, fp[0].blk);
    if (!restart && watch_on && i_p2.pred_start == watch_pc) begin
      watch_pairs++;
      if (second) watch_seconds++;
      if (misselect) watch_misselects++;
    end

    // Writer of this cycle's select write, if P2 makes one
    p2_writer = '{
        valid: 1'b1,
        from_p2: 1'b1,
        restart: restart,
        pred_start: restart ? pc_t'(0) : i_p2.pred_start,
        first_start: i_p2.start[0],
        snap: restart ? fp[0].blk.snap : last_blk.snap,
        firm: block_firm(fp[0].blk)
    };
    // The judgement made for a dropped restart pair must agree with P2's own
    if (restart && second) begin
      pc_t judged_c2;
      bit  judged_known;
      bit  judged_restart;
      judged_restart = restart_would_misselect(i_p2.start[0], i_p2.clear_slots[0], judged_c2,
                                               judged_known);
      if (judged_known) begin
        restart_judged++;
        if (judged_restart != misselect || judged_c2 != i_p2.start[1]) begin
          restart_judge_wrong++;
          $error("[pred_mon] restart pair %h, %h: misselect %0b, judged %0b with second block %h",
                 i_p2.start[0], i_p2.start[1], misselect, judged_restart, judged_c2);
        end
      end
    end
    if (i_p2_pred[1].valid != (second && !misselect))
      pair_error("second written", "second block written", $sformatf(
                 " %0b, model %0b", i_p2_pred[1].valid, second && !misselect));
    if (second && !misselect) begin
      fp[1] = model.lookup(i_p2.start[1], i_p2_snap[1], block_link[1], block_ipl(1),
                           i_p2.clear_slots[1], i_pred_enable, top_after[0]);
      next[1] = fp[1].next_known ? fp[1].blk.next : i_p2_pred[1].next;
      top_after[1] = ras_after(top_after[0], fp[1].blk.ras_op, return_address(fp[1].blk));
      check_block(1, i_p2_pred[1], fp[1]);
      hit[1] = sel_for_block(entry[1], tag[1], i_p2.start[1], fp[1].blk.upd);
      note_other_exit(entry[1], tag[1], fp[1].blk);
    end

    want_correct = '0;
    want_sel = '0;
    want_l0 = '0;
    c2_known = 1'b1;

    // The L0's claim for the last block of the pair, and the entry that gave it
    last = second ? 1 : 0;
    claim = '0;
    claim_index = -1;
    if (l0_enable_p1) begin
      claim_index = model.find_l0(l0_key(i_p2.start[last], i_p2.pred_start));
      claim = model.read_l0(l0_key(i_p2.start[last], i_p2.pred_start));
    end
    if (!dual_enable_p1) claim.pair.blk_valid[1] = 1'b0;
    last_claim = claim;

    if (misselect) begin
      // Correction from B1's own select entry, entry K and the L0 entry of X rewritten
      c2_valid = select_second(
          hit[0],
          next[0],
          i_dual_enable,
          fp[0].blk.btb_hit,
          fp[0].blk.second_target,
          fp[0].second_known,
          top_after[0],
          c2,
          c2_known
      );
      if (exits_indirect(fp[0].blk)) c2_valid = 1'b0;
      want_correct = '{
          valid: 1'b1,
          misselect: 1'b1,
          blk_valid: {c2_valid, 1'b1},
          start: '{c2, next[0]},
          pred_start: i_p2.start[0],
          pred_upd: fp[0].blk.upd,
          sel_key: key[0],
          sel_upd: entry[0].upd
      };
      want_sel = '{
          valid: 1'b1,
          key: i_p2.sel_key,
          entry: select_write_entry(
              block_sel_code(fp[0].blk), chose, chose_tag, pair_tag, pair_shared,
              block_firm(fp[0].blk), 1'b0, sel_level(restart)
          )
      };
      // A restart pair has no X, so no L0 write
      if (!restart) want_l0 = fill_l0_write(want_sel.entry, next[0], fp[0].blk.upd);
      else restart_misselects++;
    end else begin
      fill = !second && i_dual_enable;
      if (fill && !restart && last_valid && exits_indirect(last_blk)) begin
        fill = 1'b0;
        fills_after_indirect++;
      end
      if (fill) begin
        fills++;
        want_sel = '{
            valid: 1'b1,
            key: i_p2.sel_key,
            entry: select_write_entry(
                block_sel_code(fp[0].blk), chose, chose_tag, pair_tag, pair_shared,
                block_firm(fp[0].blk), 1'b1, sel_level(restart)
            )
        };
        if (!restart) want_l0 = fill_l0_write(want_sel.entry, next[0], fp[0].blk.upd);
        else restart_fills++;
        if (want_sel.entry.valid) fills_confirmed++;
        model.note_fill(block_sel_code(fp[0].blk), chose, chose_tag, block_firm(fp[0].blk));
      end

      // Next pair after the last block Z, against the L0's claim for Z
      c2_valid = select_second(
          hit[last],
          next[last],
          i_dual_enable,
          fp[last].blk.btb_hit,
          fp[last].blk.second_target,
          fp[last].second_known,
          top_after[last],
          c2,
          c2_known
      );
      if (exits_indirect(fp[last].blk)) begin
        c2_valid = 1'b0;
        indirect_ends++;
      end
      // An L0 pair without a second block goes on alone where C2 exists, and the next pair
      // fills
      alone = claim.hit && !claim.pair.blk_valid[1] && c2_valid;
      override = !claim.hit || (claim.pair.blk_valid[1] && !c2_valid) ||
          claim.pair.start[0] != next[last] || claim.pair.upd[0] != fp[last].blk.upd ||
          (c2_valid && claim.pair.blk_valid[1] && claim.pair.upd[1] != entry[last].upd) ||
          (c2_valid && claim.pair.blk_valid[1] && c2_known && claim.pair.start[1] != c2);
      if (!override && alone) l0_alone++;
      if (!override && !alone && c2_valid && !c2_known) begin
        // The second-block target was never written: take the design's decision and pair
        override = i_correct.valid;
        decisions_adopted++;
      end
      if (!c2_known) second_unknown++;
      if (override) begin
        overrides++;
        want_correct = '{
            valid: 1'b1,
            misselect: 1'b0,
            blk_valid: {c2_valid, 1'b1},
            start: '{c2, next[last]},
            pred_start: i_p2.start[last],
            pred_upd: fp[last].blk.upd,
            sel_key: key[last],
            sel_upd: entry[last].upd
        };
        // A fill whose L0 pair has a second block keeps the L0 write
        if (fill && want_l0.pair.blk_valid[1]) begin
          fill_l0_kept++;
        end else begin
          want_l0 = '{
              valid: 1'b1,
              key: l0_key(i_p2.start[last], i_p2.pred_start),
              pair: '{
                  blk_valid: {c2_valid, 1'b1},
                  start: '{c2, next[last]},
                  upd: '{entry[last].upd, fp[last].blk.upd}
              }
          };
        end
      end
    end

    // A right claim confirms its entry, unless it went on alone where C2 exists
    claim_right = !misselect && claim.hit && !override && !alone;

    correct_checks++;
    diff = correct_diff(i_correct, want_correct, c2_known);
    if (diff != "") pair_error({"correction", diff}, "correction", diff);
    sel_write_checks++;
    diff = "";
    if (i_sel_write.valid != want_sel.valid) diff = " valid";
    else if (want_sel.valid && i_sel_write.key != want_sel.key) diff = " key";
    else if (want_sel.valid && !sel_stored_same(i_sel_write.entry, want_sel.entry))
      diff = $sformatf(
          " entry %s, model %s", show_sel(i_sel_write.entry), show_sel(want_sel.entry)
      );
    if (diff == "" && want_sel.valid) diff = tag_diff(i_sel_write.entry, p2_tag);
    if (diff != "") pair_error("select write", "select write", diff);
    if (i_l0_write.valid || want_l0.valid) l0_checks++;
    diff = l0_diff(i_l0_write, want_l0, c2_known);
    if (diff != "") begin
      l0_mismatches++;
      pair_error({"L0 write", diff}, $sformatf(
                 "L0 write (model key %h %b %h %h)",
                 want_l0.key,
                 want_l0.pair.blk_valid,
                 want_l0.pair.start[0],
                 want_l0.pair.start[1]
                 ), diff);
    end

    // The pair followed from the cycles before must be this one
    if (ahead_valid && ahead_due == cycle) begin
      ahead_checks++;
      if (!second || i_p2.start[0] != ahead_start[0] || i_p2.start[1] != ahead_start[1] ||
          i_p2.sel_upd != ahead_sel_upd ||
          !same_history(
              i_p2_snap[0], stream_snap(stream_n)
          ) || !same_history(
              i_p2_snap[1], stream_snap(stream_n + 1)
          )) begin
        ahead_wrong++;
        $display("[pred_mon] cycle %0d pair %h, %h in P2, followed from P1 or P0 as %h, %h", cycle,
                 i_p2.start[0], i_p2.start[1], ahead_start[0], ahead_start[1]);
        $error("[pred_mon] the pair in P2 is not the one the cycles before gave");
      end else begin
        // The judgement made for a dropped pair must agree with P2's own
        if (misselect) ahead_misselects++;
        judged = would_misselect(stream_snap(stream_n), known);
        if (known && judged != misselect) begin
          ahead_wrong++;
          $display("[pred_mon] cycle %0d pair %h, %h: misselect %0b, judged %0b", cycle,
                   ahead_start[0], ahead_start[1], misselect, !misselect);
          $error("[pred_mon] the misselect judgement of a followed pair differs from P2's");
        end
      end
    end

    // Without a correction the L0's pair moves on to P2 in the next cycle, and a correction
    // pair reaches P2 one cycle later. An L0 pair that goes on alone brings no second block,
    // so there is no pair to follow.
    ahead_valid = c2_valid && c2_known && !(alone && !override) &&
        (i_correct.valid == want_correct.valid);
    ahead_due = want_correct.valid ? cycle + 2 : cycle + 1;
    // A misselect predicts the next pair from B1
    ahead_start = misselect ? '{next[0], c2} : '{next[last], c2};
    ahead_sel_upd = misselect ? entry[0].upd : entry[last].upd;
    ahead_pred_upd = misselect ? fp[0].blk.upd : fp[last].blk.upd;
    ahead_pred_start = misselect ? i_p2.start[0] : i_p2.start[last];
    ahead_top = misselect ? top_after[0] : top_after[last];

    // The block the next pair is predicted from
    last = (second && !misselect) ? 1 : 0;
    last_valid = 1'b1;
    last_key = l0_key(i_p2.start[last], i_p2.pred_start);
    last_blk = fp[last].blk;
    last_sel_key = key[last];
    last_sel_entry = entry[last];
    last_sel_writer = model.read_sel_writer(key[last]);
    last_sel_tag = tag[last];
  endfunction

  // L0 write of a misselect or fill, keyed by the block X the pair was predicted from. Its
  // second block stands only when the code just written gives one after X.
  function automatic l0_write_t fill_l0_write(sel_entry_t code, pc_t b1_next, hist_upd_t b1_upd);
    l0_write_t wr;
    wr.valid = 1'b1;
    wr.key = last_key;
    wr.pair.blk_valid = {code.valid && (code.code != SEL_LONG || last_blk.btb_hit), 1'b1};
    if (code.valid && code.code == SEL_LONG && !last_blk.btb_hit) l0_long_cut++;
    wr.pair.start = '{b1_next, i_p2.start[0]};
    wr.pair.upd   = '{b1_upd, i_p2.pred_upd};
    return wr;
  endfunction

  // Folds and path history of a raw history, as a snapshot holds them
  function automatic hist_snap_t snap_of(raw_hist_t h);
    hist_snap_t snap;
    snap = '0;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      snap.fold_idx[t]  = TAGE_IDX_W'(fold_history(h.ghist, TAGE_HIST_LEN[t], TAGE_IDX_W));
      snap.fold_tag[t]  = TAGE_TAG_W'(fold_history(h.ghist, TAGE_HIST_LEN[t], TAGE_TAG_W));
      snap.fold_tag2[t] = FOLD_TAG2_W'(fold_history(h.ghist, TAGE_HIST_LEN[t], FOLD_TAG2_W));
    end
    snap.phist = h.phist;
    snap.ipath = h.ipath;
    return snap;
  endfunction

  function automatic bit same_history(hist_snap_t a, hist_snap_t b);
    return a.fold_idx == b.fold_idx && a.fold_tag == b.fold_tag && a.fold_tag2 == b.fold_tag2 &&
        a.phist == b.phist && a.ipath == b.ipath;
  endfunction

  function automatic raw_hist_t advance(raw_hist_t h, hist_upd_t upd, pc_t next);
    raw_hist_t result;
    result = h;
    result.ghist = result.ghist << upd.nt_count;
    if (upd.taken) begin
      result.ghist = {result.ghist[GHIST_BUF-2:0], 1'b1};
      result.phist = {result.phist[PHIST_W-3:0], next[2:1]};
      result.ipath = ipath_after(result.ipath, next);
    end
    return result;
  endfunction

  function automatic void stream_reset();
    stream_hist.delete();
    stream_base = 0;
    stream_n = 0;
    stream_seeded = 1'b0;
    restart_pending = 1'b1;
    restart_be = 1'b1;
    restart_named = '0;
    foreach (hist_before_valid[i]) hist_before_valid[i] = 1'b0;
  endfunction

  // Block n of the stream since the last restart uses the history before block n-2, blocks 0
  // and 1 the history before block 0. A back-end restart starts from the committed history. An
  // internal one starts from the named block's history with its cut part, whose length is found
  // from the restart block's folds.
  function automatic void check_lag(pred_block_t blk, ftq_idx_t idx);
    raw_hist_t  want;
    hist_snap_t want_snap;
    if (restart_pending) begin
      raw_hist_t first;
      restart_pending = 1'b0;
      stream_hist.delete();
      stream_upd.delete();
      stream_base = 0;
      stream_n = 0;
      stream_seeded = 1'b0;
      if (restart_be) begin
        first.ghist   = i_commit_ghist;
        first.phist   = blk.snap.phist;
        first.ipath   = blk.snap.ipath;
        stream_seeded = 1'b1;
      end else if (hist_before_valid[restart_named]) begin
        lag_restores++;
        for (int taken = 0; taken < 2 && !stream_seeded; taken++) begin
          for (int zeros = 0; zeros <= LAG_SEARCH_MAX && !stream_seeded; zeros++) begin
            first = hist_before[restart_named];
            first.ghist = first.ghist << zeros;
            if (taken == 1) first.ghist = {first.ghist[GHIST_BUF-2:0], 1'b1};
            first.phist = blk.snap.phist;
            first.ipath = blk.snap.ipath;
            if (same_history(snap_of(first), blk.snap)) stream_seeded = 1'b1;
          end
        end
        if (!stream_seeded) begin
          lag_restore_fails++;
          lag_mismatches++;
          if (lag_mismatches <= PRINT_MAX)
            $display(
                "[pred_mon] cycle %0d restart block %h: no cut of block %0d/%0d gives its folds",
                cycle,
                blk.start,
                restart_named.entry,
                restart_named.pos
            );
          $error("[pred_mon] restart history of block %h is not the named block's history",
                 blk.start);
        end
      end
      if (stream_seeded) stream_hist.push_back(first);
    end
    if (!stream_seeded) begin
      lag_unseeded++;
      hist_before_valid[idx] = 1'b0;
      return;
    end
    want = stream_hist[((stream_n>=2)?stream_n-2 : 0)-stream_base];
    want_snap = snap_of(want);
    lag_checks++;
    if (!same_history(want_snap, blk.snap)) begin
      lag_mismatches++;
      if (lag_mismatches <= PRINT_MAX)
        $display(
            "[pred_mon] cycle %0d block %0d of the stream (%h, FTQ %0d/%0d): snapshot %h/%h/%h path %h, expected %h/%h/%h path %h",
            cycle,
            stream_n,
            blk.start,
            idx.entry,
            idx.pos,
            blk.snap.fold_idx,
            blk.snap.fold_tag,
            blk.snap.fold_tag2,
            blk.snap.phist,
            want_snap.fold_idx,
            want_snap.fold_tag,
            want_snap.fold_tag2,
            want_snap.phist
        );
      $error("[pred_mon] block %h does not use the history two blocks back", blk.start);
    end
    // The snapshot pointers of a pair give the length of the update two blocks before B1
    if (idx.pos == 1'b0 && i_p2.pred_valid) begin
      logic [4:0] want_len;
      logic [4:0] seen_len;
      want_len = (stream_n >= 2) ? upd_len(stream_upd[stream_upd.size()-2]) : '0;
      seen_len = 5'(i_p2_snap[1].ptr - i_p2_snap[0].ptr);
      link_len_checks++;
      if (seen_len != want_len) begin
        lag_mismatches++;
        if (lag_mismatches <= PRINT_MAX)
          $display(
              "[pred_mon] cycle %0d block %0d of the stream (%h): snapshot pointers %0d apart, update two blocks back adds %0d",
              cycle, stream_n, blk.start, seen_len, want_len);
        $error("[pred_mon] snapshot pointers of the pair of block %h do not give its link",
               blk.start);
      end
    end
    stream_upd.push_back(blk.upd);
    while (stream_upd.size() > 2) void'(stream_upd.pop_front());

    hist_before[idx] = stream_hist[stream_n-stream_base];
    hist_before_valid[idx] = 1'b1;
    stream_hist.push_back(advance(stream_hist[stream_n-stream_base], blk.upd, blk.next));
    stream_n++;
    while (stream_hist.size() > 3) begin
      void'(stream_hist.pop_front());
      stream_base++;
    end
  endfunction

  // Lookup history of block n of the stream since the last restart
  function automatic hist_snap_t stream_snap(int n);
    return snap_of(stream_hist[((n>=2)?n-2 : 0)-stream_base]);
  endfunction

  function automatic void drop_error(string message);
    drop_errors++;
    $display("[pred_mon] cycle %0d dropped pair %h, %h: %s", cycle, drop_start[0], drop_start[1],
             message);
    $error("[pred_mon] a pair dropped by a redirect left a trace: %s", message);
  endfunction

  // Misselect of the followed pair by the model, judged only when it knows B1's next start
  function automatic bit would_misselect(hist_snap_t snap, output bit known);
    pred_expect_t fp;
    // Called while the pair is in P2, so its snapshot pointers are on i_p2_snap
    fp = model.lookup(ahead_start[0], snap, first_block_link(ahead_pred_upd),
                      target_hash(ahead_pred_start), 2'd0, i_pred_enable, ahead_top);
    known = fp.next_known;
    return ahead_start[1] != fp.blk.next || ahead_sel_upd != fp.blk.upd;
  endfunction

  // Misselect of the restart pair of the last restart, formed again from its restart select
  // entry as the restart read it and judged by the model. Its snapshot is on o_p2_snap.
  function automatic bit restart_would_misselect(pc_t start, logic [1:0] clear, output pc_t c2,
                                                 output bit known);
    sel_entry_t   entry;
    sel_key_t     key;
    pred_expect_t fp;
    known = 1'b0;
    key   = restart_key_of(start);
    entry = sel_for_block(model.read_sel(key), model.read_sel_tag(key), start, '0);
    if (restart_entry_kept && key == restart_key)
      entry = sel_for_block(restart_entry, restart_tag, start, '0);
    if (!restart_second(entry, start, dual_enable_back[1], c2)) return 1'b0;
    fp = model.lookup(start, i_p2_snap[0], '0, '0, clear, i_pred_enable, i_ras_top);
    known = fp.next_known;
    return c2 != fp.blk.next || entry.upd != fp.blk.upd;
  endfunction

  // A winning redirect in the cycle the restart pair of the redirect before is due in P2. No
  // pair is followed there, because the restart pair comes from no written block.
  function automatic void redirect_meets_restart_pair();
    pc_t c2;
    bit  known;
    if (ahead_valid || !restart_pending || !restart_seen || cycle != restart_cycle + 3) return;
    drop_seen++;
    drop_restart_seen++;
    if (!restart_would_misselect(restart_pc, restart_clear, c2, known)) return;
    if (!known) begin
      drop_unknown++;
      return;
    end
    drop_would++;
    drop_watch = 1'b1;
    drop_src = i_redirect.src;
    drop_named = i_redirect.ftq;
    drop_target = pc_t'(i_redirect.target);
    drop_start = '{restart_pc, c2};
  endfunction

  // A winning redirect against the pair due in P2. Whether that pair would have misselected is
  // found from the model, and its snapshots on o_p2_snap tell that it did reach P2. The buffer
  // pointer of a snapshot is left out, because the model keeps no buffer.
  function automatic void redirect_meets_pair();
    hist_snap_t snap  [2];
    bit         known;
    if (!ahead_valid || ahead_due != cycle || restart_pending || !stream_seeded) return;
    drop_seen++;
    snap[0] = stream_snap(stream_n);
    snap[1] = stream_snap(stream_n + 1);
    if (!same_history(i_p2_snap[0], snap[0]) || !same_history(i_p2_snap[1], snap[1])) begin
      drop_not_in_p2++;
      return;
    end
    if (!would_misselect(snap[0], known)) return;
    if (!known) begin
      drop_unknown++;
      return;
    end
    drop_would++;
    drop_watch = 1'b1;
    drop_src = i_redirect.src;
    drop_named = i_redirect.ftq;
    drop_target = pc_t'(i_redirect.target);
    drop_start = ahead_start;
  endfunction

  // Until the restart block is written, P2 may write nothing. That block must stand alone at
  // the redirect target in the entry after the named block, with its history checked.
  function automatic void drop_watch_cycle();
    if (!drop_watch) return;
    if (i_p2_pred[0].valid) begin
      if (i_p2_pred[0].start != drop_target)
        drop_error(
            $sformatf(
            "first block written %h, not the redirect target %h", i_p2_pred[0].start, drop_target));
      if (i_wr_idx.entry != drop_named.entry + 1'b1)
        drop_error(
            $sformatf(
            "restart block written to entry %0d, named entry %0d", i_wr_idx.entry, drop_named.entry
            ));
      drop_before = '{
          fold_checks,
          fold_mismatches,
          lag_restores,
          lag_restore_fails,
          lag_mismatches,
          drop_errors
      };
    end else if (i_correct.valid || i_sel_write.valid || i_l0_write.valid) begin
      drop_error($sformatf(
                 "correction %0b, select write %0b, L0 write %0b before the restart block",
                 i_correct.valid,
                 i_sel_write.valid,
                 i_l0_write.valid
                 ));
      drop_watch = 1'b0;
    end else if (i_redirect.valid) begin
      drop_cancelled++;
      drop_watch = 1'b0;
    end
  endfunction

  // After the restart block's checks: its folds against the committed history (back end), or
  // its history traced back to the named block (align)
  function automatic void drop_watch_done();
    bit history_checked;
    if (!drop_watch || !i_p2_pred[0].valid) return;
    drop_watch = 1'b0;
    if (drop_src == SRC_BE)
      history_checked = fold_checks > drop_before[0] && fold_mismatches == drop_before[1];
    else
      history_checked = lag_restores > drop_before[2] && lag_restore_fails == drop_before[3] &&
          lag_mismatches == drop_before[4];
    if (!history_checked) drop_error("the restart block's history was not checked or differs");
    if (drop_errors != drop_before[5]) return;
    if (drop_src == SRC_BE) begin
      drop_confirmed[0]++;
      drop_now[0] = 1'b1;
    end else if (drop_src == SRC_ALIGN) begin
      drop_confirmed[1]++;
      drop_now[1] = 1'b1;
    end
  endfunction

  // Folds of the first block after a back-end redirect or reset, against the committed history
  function automatic void check_folds(pred_block_t blk);
    string diff;
    diff = "";
    for (int t = 0; t < TAGE_TABLES; t++) begin
      logic [ TAGE_IDX_W-1:0] want_idx;
      logic [ TAGE_TAG_W-1:0] want_tag;
      logic [FOLD_TAG2_W-1:0] want_tag2;
      want_idx  = TAGE_IDX_W'(fold_history(i_commit_ghist, TAGE_HIST_LEN[t], TAGE_IDX_W));
      want_tag  = TAGE_TAG_W'(fold_history(i_commit_ghist, TAGE_HIST_LEN[t], TAGE_TAG_W));
      want_tag2 = FOLD_TAG2_W'(fold_history(i_commit_ghist, TAGE_HIST_LEN[t], FOLD_TAG2_W));
      if (blk.snap.fold_idx[t] != want_idx)
        diff = {diff, $sformatf(" fold_idx[%0d] %h/%h", t, blk.snap.fold_idx[t], want_idx)};
      if (blk.snap.fold_tag[t] != want_tag)
        diff = {diff, $sformatf(" fold_tag[%0d] %h/%h", t, blk.snap.fold_tag[t], want_tag)};
      if (blk.snap.fold_tag2[t] != want_tag2)
        diff = {diff, $sformatf(" fold_tag2[%0d] %h/%h", t, blk.snap.fold_tag2[t], want_tag2)};
    end
    fold_checks++;
    if (diff != "") begin
      fold_mismatches++;
      if (fold_mismatches <= PRINT_MAX)
        $display(
            "[pred_mon] cycle %0d first block %h after the redirect of cycle %0d, seen/expected:%s",
            cycle,
            blk.start,
            fold_armed_cycle,
            diff
        );
      $error("[pred_mon] folded history of block %h differs from the committed path", blk.start);
    end
  endfunction

  // A redirect discards every block written after the block it names
  function automatic void drop_younger(ftq_idx_t named);
    int cut;
    int prev;
    cut  = -1;
    prev = -1;
    for (int i = written.size() - 1; i >= 0 && (cut < 0 || prev < 0); i--) begin
      if (cut < 0 && written[i].idx.entry == named.entry && written[i].idx.pos <= named.pos)
        cut = i;
      if (prev < 0 && written[i].idx.entry == named.entry - 1'b1) prev = i;
    end
    // A bad restart takes an entry without a write, so its last write is stale
    if (prev > cut) cut = prev;
    if (cut >= 0) begin
      while (written.size() > cut + 1) void'(written.pop_back());
    end
  endfunction

  // An issued direction update: its block's lookup, pred_taken and the issue rule. Returns the
  // lookup's link, which the update's index uses.
  function automatic link_t check_dir_update(dir_update_t upd);
    link_t link;
    int    pos;
    string diff;
    // Two blocks can share start and snapshot: the first two blocks after a redirect use the
    // same history, and a block cut to nothing by a trap is fetched again after mret. Of those,
    // the oldest whose directions the update carries and whose lookup makes it due is taken,
    // else the oldest with those directions, else the oldest. Such blocks can read the same
    // directions under different links (a one-block loop right after a restart has link 0 and
    // then the restart block's update), so among them the one with the update's link goes first.
    pos = -1;
    for (int pass = 0; pass < 4 && pos < 0; pass++) begin
      foreach (written[i]) begin
        if (written[i].start != upd.start || written[i].snap != upd.snap) continue;
        if (pass == 0 && written[i].link != upd.link) continue;
        if (pass < 3 && written[i].dir.taken != upd.pred_taken) continue;
        if (pass < 2 && !dir_update_due(upd.cond, upd.taken, written[i].dir)) continue;
        pos = i;
        break;
      end
    end
    for (int i = 0; i < pos; i++) begin
      if (written[i].start == upd.start && written[i].snap == upd.snap) begin
        dir_later_match++;
        break;
      end
    end
    if (pos < 0) begin
      dir_unmatched++;
      dir_issue_errors++;
      $display("[pred_mon] cycle %0d direction update of %h cond %h matches no block written",
               cycle, upd.start, upd.cond);
      $error("[pred_mon] direction update of block %h with no FTQ write", upd.start);
      return '0;
    end
    repeat (pos) void'(written.pop_front());
    link = written[0].link;
    diff = "";
    if (upd.pred_taken != written[0].dir.taken) diff = {diff, " pred_taken"};
    if (!dir_update_due(upd.cond, upd.taken, written[0].dir)) diff = {diff, " not_due"};
    dir_issue_checks++;
    if (diff != "") begin
      dir_issue_errors++;
      if (dir_issue_errors <= PRINT_MAX) begin
        $display(
            "[pred_mon] cycle %0d direction update of %h differs in:%s\n  update cond %h taken %h pred_taken %h\n  lookup taken %h alt %h tag_hit %b u %h provider %h prov_ctr %h",
            cycle, upd.start, diff, upd.cond, upd.taken, upd.pred_taken, written[0].dir.taken,
            written[0].dir.alt_taken, written[0].dir.tag_hit, written[0].dir.u,
            written[0].dir.provider, written[0].dir.prov_ctr);
      end
      $error("[pred_mon] direction update of block %h breaks the issue rule", upd.start);
    end
    void'(written.pop_front());
    return link;
  endfunction

  // A direction update indexes with its lookup's link, which the FTQ kept, so the model applies
  // it with the link it formed for that lookup
  function automatic void check_dir_link(dir_update_t upd, link_t lookup_link);
    if (upd.link == lookup_link) return;
    dir_link_differs++;
    if (dir_link_differs <= print_max)
      $display("[pred_mon] cycle %0d direction update of %h carries link %h, its lookup used %h",
               cycle, upd.start, upd.link, lookup_link);
    $error("[pred_mon] direction update of block %h has another link than its lookup", upd.start);
  endfunction

  initial
    forever begin
      @(posedge i_clk);
      cycle <= cycle + 1;
      if (!i_rst_n) begin
        model.reset();
        pending.delete();
        recent_start.delete();
        written.delete();
        ind_links.delete();
        sel_pending.delete();
        repl_expected.delete();
        retired_a_valid = 1'b0;
        l0_pending.delete();
        l0_enable_p1 = 1'b0;
        last_valid   = 1'b0;
        restart_seen = 1'b0;
        restart_entry_kept = 1'b0;
        dual_enable_back = '0;
        ahead_valid  = 1'b0;
        drop_watch   = 1'b0;
        o_dropped_be <= 1'b0;
        o_dropped_align <= 1'b0;
        o_misselect <= 1'b0;
        stream_reset();
        fold_armed = 1'b1;
        fold_armed_cycle = cycle;
        update_history <= '0;
      end else begin
        // Updates the lookups in this cycle's P2 could see
        while (pending.size() > 0 && pending[0].cycle <= cycle - longint'(UPDATE_SEEN_AFTER)) begin
          model.apply_dir(pending[0].dir, pending[0].dir_link);
          model.apply_btb(pending[0].btb);
          model.apply_ind(pending[0].ind);
          pending.pop_front();
        end

        // Select and L0 writes the pair in P2 could see
        while (sel_pending.size() > 0 &&
               sel_pending[0].cycle <= cycle - longint'(SEL_SEEN_AFTER)) begin
          keep_restart_entry(sel_pending[0].wr, sel_pending[0].cycle);
          model.apply_sel(sel_pending[0].wr, sel_pending[0].writer, sel_pending[0].tag);
          void'(sel_pending.pop_front());
        end
        while (l0_pending.size() > 0 && l0_pending[0].cycle <= cycle - longint'(L0_SEEN_AFTER)) begin
          model.apply_l0(l0_pending[0].cycle, l0_pending[0].wr, l0_pending[0].claim_index,
                         l0_pending[0].claim_right, l0_pending[0].claim_used);
          void'(l0_pending.pop_front());
        end

        claim_index = -1;
        claim_right = 1'b0;
        drop_now = '0;
        misselect_now = 1'b0;
        misselect_restart_now = 1'b0;
        misselect_history_now = 1'b0;
        misselect_cause_now = MS_UNNAMED;
        p2_writer = '0;
        p2_tag = '0;
        drop_watch_cycle();
        // Bit j of the history is the cycle c-1-j. An update reads through the second block's
        // RAM copy, so none may start in the cycle a second block was looked up.
        if (i_p2.valid && update_history[1]) begin
          if (i_p2.blk_valid[1]) begin
            busy_lookups++;
            $error("[pred_mon] pair %h %h looked up a second block while an update started",
                   i_p2.start[0], i_p2.start[1]);
          end else begin
            shared_lookups++;
          end
        end

        if (i_p2_pred[0].valid) begin
          check_pair();
        end else if (i_p2_pred[1].valid || i_correct.valid || i_sel_write.valid ||
                     i_l0_write.valid) begin
          stray_writes++;
          pair_error("stray", "P2 output without an FTQ write", $sformatf(
                     " block1 %0b correct %0b select write %0b L0 write %0b",
                     i_p2_pred[1].valid,
                     i_correct.valid,
                     i_sel_write.valid,
                     i_l0_write.valid
                     ));
        end

        for (int k = 0; k < 2; k++) begin
          if (i_p2_pred[k].valid) begin
            written_t rec;
            ftq_idx_t idx;
            foreach (recent_start[i]) begin
              if (recent_start[i] == i_p2_pred[k].start) same_row++;
            end
            if (k == 0 && fold_armed) begin
              check_folds(i_p2_pred[k]);
              fold_armed = 1'b0;
            end
            idx = i_wr_idx;
            idx.pos = 1'(k);
            check_lag(i_p2_pred[k], idx);
            rec.seq   = write_seq++;
            rec.idx   = idx;
            rec.start = i_p2_pred[k].start;
            rec.snap  = i_p2_pred[k].snap;
            rec.link  = block_link[k];
            rec.dir   = i_p2_pred[k].dir;
            written.push_back(rec);
            note_ind_link(i_p2_pred[k].start, i_p2_pred[k].snap.ipath, block_ipl(k));
            if (written.size() > WRITTEN_KEEP) void'(written.pop_front());
          end
        end
        drop_watch_done();
        o_dropped_be <= drop_now[0];
        o_dropped_align <= drop_now[1];
        o_misselect <= misselect_now;
        o_misselect_restart <= misselect_restart_now;
        o_misselect_history <= misselect_history_now;
        o_misselect_cause <= misselect_cause_now;
        o_zero_sel_fills <= model.zero_sel_fills;
        o_ind_over_cond <= model.ind_over_cond;
        // Pairs held by the FTQ stall are not followed
        if (ahead_valid && i_ftq_stall && cycle < ahead_due) ahead_valid = 1'b0;

        if (trace) begin
          if (i_sel_upd.valid)
            $display(
                "[pred_trace] %0d updq select write %0d/%0d %s",
                cycle,
                i_sel_upd.key.table_id,
                i_sel_upd.key.row,
                show_sel(
                    i_sel_upd.entry
                )
            );
          if (i_sel_write.valid)
            $display(
                "[pred_trace] %0d P2 select write %0d/%0d %s",
                cycle,
                i_sel_write.key.table_id,
                i_sel_write.key.row,
                show_sel(
                    i_sel_write.entry
                )
            );
          if (i_l0_write.valid)
            $display(
                "[pred_trace] %0d L0 write %h: %b %h %h",
                cycle,
                i_l0_write.key,
                i_l0_write.pair.blk_valid,
                i_l0_write.pair.start[0],
                i_l0_write.pair.start[1]
            );
          if (i_p2.valid)
            $display(
                "[pred_trace] %0d P2 %b %h %h written %b%b correct %0b/%0b %h %h",
                cycle,
                i_p2.blk_valid,
                i_p2.start[0],
                i_p2.start[1],
                i_p2_pred[1].valid,
                i_p2_pred[0].valid,
                i_correct.valid,
                i_correct.misselect,
                i_correct.start[0],
                i_correct.start[1]
            );
          if (i_redirect.valid) $display("[pred_trace] %0d redirect", cycle);
        end

        // This cycle's select writes, the update queue's first so that P2 wins on one entry
        note_retired();
        if (i_sel_upd.valid) begin
          sel_upd_checks++;
          if (i_sel_upd.entry.valid || i_sel_upd.entry.conf != '0) begin
            sel_upd_errors++;
            $error("[pred_mon] update-queue select write %0d/%0d %s is valid or has a count",
                   i_sel_upd.key.table_id, i_sel_upd.key.row, show_sel(i_sel_upd.entry));
          end
          begin
            model_tag_t upd_tag;
            string      diff;
            upd_tag = replacement_tag(i_sel_upd);
            diff = tag_diff(i_sel_upd.entry, upd_tag);
            if (diff != "") begin
              sel_upd_errors++;
              $error("[pred_mon] update-queue select write %0d/%0d%s", i_sel_upd.key.table_id,
                     i_sel_upd.key.row, diff);
            end
            sel_pending.push_back('{
                cycle: cycle,
                wr: i_sel_upd,
                writer: '{valid: 1'b1, default: '0},
                tag: upd_tag
            });
          end
        end
        if (i_sel_write.valid)
          sel_pending.push_back('{cycle: cycle, wr: i_sel_write, writer: p2_writer, tag: p2_tag});
        // Every written pair whose claim an entry gave marks that entry used
        if (i_l0_write.valid || claim_index >= 0)
          l0_pending.push_back('{
              cycle: cycle,
              wr: i_l0_write,
              claim_index: claim_index,
              claim_right: claim_right,
              claim_used: 1'b1
          });
        if (i_redirect.valid && i_redirect.src inside {SRC_BE, SRC_ALIGN})
          redirect_meets_restart_pair();
        l0_enable_p1   = i_l0_enable;
        dual_enable_p1 = i_dual_enable;
        dual_enable_back = {dual_enable_back[0], i_dual_enable};
        if (i_restart.valid && !i_restart.bad) begin
          restart_seen = 1'b1;
          restart_cycle = cycle;
          restart_pc = i_restart.pc;
          restart_key = restart_key_of(i_restart.pc);
          restart_entry_kept = 1'b0;
        end

        // Redirects after this cycle's write, which is younger than any block they name
        if (i_redirect.valid) begin
          if (i_redirect.src inside {SRC_BE, SRC_ALIGN}) redirect_meets_pair();
          ahead_valid = 1'b0;
          drop_younger(i_redirect.ftq);
          restart_pending = 1'b1;
          restart_clear = i_redirect.clear_slots;
          restart_be = i_redirect.src == SRC_BE;
          restart_named = i_redirect.ftq;
          if (i_redirect.src == SRC_BE) begin
            fold_armed = 1'b1;
            fold_armed_cycle = cycle;
          end else begin
            fold_armed = 1'b0;
          end
        end

        if (i_ind_upd.valid) check_ind_update(i_ind_upd);

        dir_link_found = '0;
        if (i_dir_upd.valid) begin
          dir_link_found = check_dir_update(i_dir_upd);
          check_dir_link(i_dir_upd, dir_link_found);
        end

        // Record this cycle's updates
        if (i_dir_upd.valid || i_btb_upd.valid || i_ind_upd.valid) begin
          update_rec_t rec;
          rec.cycle = cycle;
          rec.dir   = i_dir_upd;
          rec.dir_link = dir_link_found;
          rec.btb   = i_btb_upd;
          rec.ind   = i_ind_upd;
          pending.push_back(rec);
          update_cycles++;
        end
        update_history <= {
          update_history[1:0], i_dir_upd.valid || i_btb_upd.valid || i_ind_upd.valid
        };

        // Starts updated lately, to count lookups that follow an update of their own row
        recent_start.delete();
        foreach (pending[i]) begin
          if (pending[i].dir.valid) recent_start.push_back(pending[i].dir.start);
          if (pending[i].btb.valid) recent_start.push_back(pending[i].btb.start);
        end
      end
    end

  function automatic void report(output int unsigned compared, output int unsigned mismatched);
    string line;
    compared = compares;
    mismatched = mismatches + fold_mismatches + dir_issue_errors + pair_mismatches + lag_mismatches +
        busy_lookups + sel_upd_errors + ind_upd_errors + dir_link_differs + repl_unexplained +
        repl_missed;
    $display("[pred_mon] %0d blocks compared, %0d mismatches, %0d with unwritten long target",
             compares, mismatches, next_unknown);
    $display("[pred_mon] %0d update cycles, %0d lookups right after an update of their row",
             update_cycles, same_row);
    $display(
        "[pred_mon] %0d single-block lookups in the cycle an update started, %0d second blocks looked up then",
        shared_lookups, busy_lookups);
    if (mismatches > 0) begin
      line = "";
      foreach (field_mismatches[name])
      line = {line, $sformatf(" %s %0d", name, field_mismatches[name])};
      $display("[pred_mon] mismatches by field:%s", line);
    end
    $display(
        "[pred_mon] applied: %0d direction, %0d target merges (%0d into another way holding the tag), %0d allocations (%0d victims), %0d indirect",
        model.dir_updates, model.btb_merges, model.btb_tag_merges, model.btb_allocs,
        model.btb_victims, model.ind_updates);
    $display(
        "[pred_mon] corners: %0d fills matched an all-zero select entry, %0d indirect fallback writes replaced a long conditional's target, u aged in T1 %0d, T2 %0d, T3 %0d, T4 %0d",
        model.zero_sel_fills, model.ind_over_cond, model.tage_aged[0], model.tage_aged[1],
        model.tage_aged[2], model.tage_aged[3]);
    $display(
        "[pred_mon] select tags: %0d P2 writes read a tag of neither the writer nor its exit, %0d wrote the shared tag, %0d decayed; %0d valid entries of another exit of the block read; replacement writes %0d that no retired pair asked for, %0d never written",
        sel_tag_misses, sel_shared_writes, sel_decays_seen, sel_other_exit, repl_unexplained,
        repl_missed);
    if (DESIGN_SEL_TAG)
      $display("[pred_mon] select tags read and written by the design: %0d checked, %0d differ",
               sel_tag_checks, sel_tag_errors);
    else $display("[pred_mon] select entries of the design carry no tag, so no tag was checked");
    line = "";
    for (int t = 0; t < TAGE_TABLES; t++)
    line = {
      line,
      $sformatf(
          " T%0d %0d/%0d/%0d/%0d/%0d/%0d",
          t + 1,
          model.tage_provided[t],
          model.tage_allocs[t],
          model.tage_merges[t],
          model.tage_u_up[t],
          model.tage_u_down[t],
          model.tage_aged[t]
      )
    };
    $display(
        "[pred_mon] tagged tables (provided slots/allocations/merges/u up/u down/aged):%s, alternate used %0d, no allocation %0d",
        line, model.tage_alt_used, model.tage_no_alloc);
    $display(
        "[pred_mon] %0d direction updates checked against their lookup, %0d errors (%0d with no FTQ write, %0d matched past an older block of the same start and snapshot)",
        dir_issue_checks, dir_issue_errors, dir_unmatched, dir_later_match);
    $display("[pred_mon] %0d restart folds checked against the committed history, %0d mismatches",
             fold_checks, fold_mismatches);
    $display(
        "[pred_mon] %0d pairs checked, %0d with a second block: %0d misselects, %0d fills, %0d overrides, %0d mismatches (%0d outputs without an FTQ write)",
        pairs, second_blocks, misselects, fills, overrides, pair_mismatches, stray_writes);
    line = "";
    for (int c = 0; c < MS_CAUSES; c++) begin
      misselect_cause_e cause;
      cause = misselect_cause_e'(c);
      line  = {line, $sformatf(" %s %0d", cause.name(), misselect_by_cause[c])};
    end
    $display("[pred_mon] misselects by cause:%s, %0d of them under another history", line,
             misselect_other_history);
    if (pair_mismatches > 0) begin
      line = "";
      foreach (pair_kinds[name]) line = {line, $sformatf(" [%s] %0d", name, pair_kinds[name])};
      $display("[pred_mon] pair mismatches by kind:%s", line);
    end
    $display(
        "[pred_mon] %0d select entries, %0d select writes, %0d corrections, %0d L0 writes (%0d mismatched), %0d alternate outcomes checked; %0d pairs with an unwritten second-block target (%0d decisions taken from the design)",
        sel_checks, sel_write_checks, correct_checks, l0_checks, l0_mismatches, alt_checks,
        second_unknown, decisions_adopted);
    $display(
        "[pred_mon] %0d pairs ended after an indirect exit, %0d fills left out after one, %0d L0 pairs cut after a SEL_LONG code of a block that missed the target array",
        indirect_ends, fills_after_indirect, l0_long_cut);
    $display(
        "[pred_mon] %0d fills wrote a valid select entry, %0d of them kept the L0 write over an override; %0d update-queue select writes, %0d of them valid",
        fills_confirmed, fill_l0_kept, sel_upd_checks, sel_upd_errors);
    $display(
        "[pred_mon] applied: %0d select writes, %0d L0 writes, %0d second-block targets (%0d found no way)",
        model.sel_writes, model.l0_writes, model.second_writes, model.second_dropped);
    $display(
        "[pred_mon] L0: %0d entries confirmed, %0d writes dropped on a confirmed entry, %0d claims from an entry written in the lookup cycle, %0d used-bit clears, %0d claims went on without the select entry's second block",
        model.l0_confirms, model.l0_dropped, model.l0_stale_claims, model.l0_used_clears,
        l0_alone);
    $display("[pred_mon] %0d indirect updates checked against the path of a lookup, %0d errors",
             ind_upd_checks, ind_upd_errors);
    $display(
        "[pred_mon] %0d restart pairs checked (%0d with a second block, %0d misselects, %0d fills, %0d with no restart seen), %0d errors",
        restart_pairs, restart_seconds, restart_misselects, restart_fills, restart_unseen,
        restart_errors);
    $display(
        "[pred_mon] %0d snapshots checked against the two-block lag, %0d mismatches (%0d internal restarts traced, %0d failed, %0d blocks after an untraced restart)",
        lag_checks, lag_mismatches, lag_restores, lag_restore_fails, lag_unseeded);
    $display(
        "[pred_mon] %0d pair snapshot pointer gaps checked against the stream, %0d direction updates with another link than their lookup's (errors)",
        link_len_checks, dir_link_differs);
    $display(
        "[pred_mon] %0d pairs in P2 followed from the L0's pair or a correction, %0d differed, %0d misselected",
        ahead_checks, ahead_wrong, ahead_misselects);
    $display(
        "[pred_mon] %0d redirects met the pair due in P2 (%0d not seen there, %0d with an unknown target): %0d would have misselected, dropped without trace after %0d back-end and %0d align redirects, %0d followed by another redirect first, %0d errors",
        drop_seen, drop_not_in_p2, drop_unknown, drop_would, drop_confirmed[0], drop_confirmed[1],
        drop_cancelled, drop_errors);
    $display(
        "[pred_mon] %0d of those redirects met a restart pair, judged again from its restart select entry, and %0d restart pairs that reached P2 were judged, %0d differently from P2",
        drop_restart_seen, restart_judged, restart_judge_wrong);
    if (watch_on)
      $display("[pred_mon] SEL_WATCH %h: %0d pairs predicted from it, %0d with a second block, %0d misselects",
               watch_pc, watch_pairs, watch_seconds, watch_misselects);
    if (settle_on) begin
      $display(
          "[pred_mon] RESTART_SETTLE %h: %0d restart pairs, %0d with a second block, %0d misselects, %0d after %0d restarts in a row with one code",
          settle_pc, settle_pairs, settle_seconds, settle_misselects, settle_errors, settle_after);
      if (settle_pairs == 0) $error("[pred_mon] no restart pair at %h to check", settle_pc);
    end
    mismatched += drop_errors + ahead_wrong + restart_judge_wrong;
    if (compares > 0 && l0_checks == 0)
      $error("[pred_mon] blocks were predicted but no L0 write was checked");
    if (compares > 0 && lag_checks == 0)
      $error("[pred_mon] blocks were predicted but no snapshot was checked against the lag");
    if (compares > 0 && fold_checks == 0)
      $error("[pred_mon] blocks were predicted but no restart folds were checked");
    if (model.dir_updates > 0 && dir_issue_checks == 0)
      $error("[pred_mon] direction updates were applied but none was checked");
  endfunction

endmodule
