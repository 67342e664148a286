// Checks every block written into the FTQ against the predictor reference model
module lk_pred_monitor
  import lk_pkg::*;
  import lk_pred_model::*;
#(
    parameter int PRINT_MAX = 5
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input pred_block_t [          1:0] i_p2_pred,
    input ftq_idx_t                    i_wr_idx,
    input p0_lookup_t                  i_p2,
    input hist_snap_t                  i_p2_snap,
    input logic                        i_pred_enable,
    input ras_top_t                    i_ras_top,
    input redirect_t                   i_redirect,
    input dir_update_t                 i_dir_upd,
    input btb_update_t                 i_btb_upd,
    input ind_update_t                 i_ind_upd,
    input l0_write_t                   i_l0_write,
    // Global history of the committed path up to the last back-end redirect, newest bit 0
    input logic        [GHIST_BUF-1:0] i_commit_ghist
);

  // An update read at t writes at t+1 and is seen by lookups from t+2. A block in P2 at c was
  // looked up at c-2, so it sees updates that started at c-4 or earlier.
  localparam int UPDATE_SEEN_AFTER = 4;

  typedef struct {
    longint      cycle;
    dir_update_t dir;
    btb_update_t btb;
    ind_update_t ind;
  } update_rec_t;

  // One block written into the FTQ, kept until its direction update or a younger one
  typedef struct {
    longint     seq;
    ftq_idx_t   idx;
    pc_t        start;
    hist_snap_t snap;
    dir_pred_t  dir;
  } written_t;

  // Updates lose to lookups while the update queue is at most half full, so a block can retire
  // and wait there for hundreds of blocks (straight-line code does this)
  localparam int WRITTEN_KEEP = 16384;

  pred_tables        model;
  written_t          written           [$];
  longint            write_seq;
  bit                fold_armed;
  longint            fold_armed_cycle;
  int unsigned       fold_checks;
  int unsigned       fold_mismatches;
  int unsigned       dir_issue_checks;
  int unsigned       dir_issue_errors;
  int unsigned       dir_unmatched;
  int unsigned       dir_later_match;
  update_rec_t       pending           [$];
  longint            cycle;
  logic        [2:0] update_history;
  int unsigned       compares;
  int unsigned       mismatches;
  int unsigned       field_checks;
  int unsigned       next_unknown;
  int unsigned       busy_lookups;
  int unsigned       same_row;
  int unsigned       update_cycles;
  int unsigned       l0_checks;
  int unsigned       l0_from_ftq;
  int unsigned       l0_from_model;
  int unsigned       l0_next_unchecked;
  int unsigned       l0_mismatches;
  pc_t               recent_start      [$];
  int unsigned       field_mismatches  [string];

  initial begin
    model = new();
    cycle = 0;
    update_history = '0;
    compares = 0;
    mismatches = 0;
    field_checks = 0;
    next_unknown = 0;
    busy_lookups = 0;
    same_row = 0;
    update_cycles = 0;
    l0_checks = 0;
    l0_from_ftq = 0;
    l0_from_model = 0;
    l0_next_unchecked = 0;
    l0_mismatches = 0;
    write_seq = 0;
    fold_armed = 1'b1;
    fold_armed_cycle = 0;
    fold_checks = 0;
    fold_mismatches = 0;
    dir_issue_checks = 0;
    dir_issue_errors = 0;
    dir_unmatched = 0;
    dir_later_match = 0;
  end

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
    return text;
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
    if (seen.btb_hit != exp.btb_hit) diff = {diff, " btb_hit"};
    if (exp.btb_hit && seen.btb_way != exp.btb_way) diff = {diff, " btb_way"};
    if (seen.ind_hit != exp.ind_hit) diff = {diff, " ind_hit"};
    field_checks += 17;
    model.count_providers(exp);
    compares++;
    if (!want.next_known) next_unknown++;
    if (diff != "") begin
      string fields[$];
      mismatches++;
      split_fields(diff, fields);
      foreach (fields[i]) field_mismatches[fields[i]]++;
      if (mismatches <= PRINT_MAX) begin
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

  // An L0 write must hold the pair that follows its key: the key's own next start and history
  // update. The block written into the FTQ in the same cycle gives them when it is the key,
  // otherwise the model's prediction of the block in P2 with the P2 snapshot. That snapshot is
  // not an observation point, so a next start from the indirect table is left unchecked there.
  function automatic void check_l0_write(l0_write_t wr);
    pc_t          want_next;
    hist_upd_t    want_upd;
    bit           next_known;
    string        source;
    string        diff;
    pred_expect_t model_pred;
    if (!wr.valid) return;
    diff = "";
    if (i_p2_pred[0].valid && i_p2_pred[0].start[PC_W-1:1] == wr.key[PC_W-1:1]) begin
      want_next  = i_p2_pred[0].next;
      want_upd   = i_p2_pred[0].upd;
      next_known = 1'b1;
      source     = "FTQ write";
      l0_from_ftq++;
    end else if (i_p2.valid && i_p2.blk_valid[0] && i_p2.start[0][PC_W-1:1] == wr.key[PC_W-1:1]) begin
      model_pred =
          model.lookup(i_p2.start[0], i_p2_snap, i_p2.clear_slots[0], i_pred_enable, i_ras_top);
      want_next = model_pred.blk.next;
      want_upd = model_pred.blk.upd;
      next_known = model_pred.next_known &&
          !(model_pred.blk.exit_valid && model_pred.blk.types[model_pred.blk.exit_slot]
            inside {SLOT_ICALL, SLOT_IJUMP});
      source = "model";
      l0_from_model++;
      if (!next_known) l0_next_unchecked++;
    end else begin
      want_next  = '0;
      want_upd   = '0;
      next_known = 1'b0;
      source     = "none";
      diff       = " key";
    end
    if (wr.pair.blk_valid != 2'b01) diff = {diff, " blk_valid"};
    if (next_known && wr.pair.start[0] != want_next) diff = {diff, " start[0]"};
    if (source != "none" && wr.pair.upd[0] != want_upd) diff = {diff, " upd[0]"};
    l0_checks++;
    if (diff != "") begin
      l0_mismatches++;
      if (l0_mismatches <= PRINT_MAX)
        $display(
            "[pred_mon] cycle %0d L0 write key %h mismatch in:%s\n  seen: valid %b start %h upd %0d/%0b\n  %s: next %h upd %0d/%0b",
            cycle,
            wr.key,
            diff,
            wr.pair.blk_valid,
            wr.pair.start[0],
            wr.pair.upd[0].nt_count,
            wr.pair.upd[0].taken,
            source,
            want_next,
            want_upd.nt_count,
            want_upd.taken
        );
      $error("[pred_mon] L0 write for %h does not hold the pair that follows it", wr.key);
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
      if (cut < 0 && written[i].idx.entry == named.entry) cut = i;
      if (prev < 0 && written[i].idx.entry == named.entry - 1'b1) prev = i;
    end
    // A bad restart takes an entry without a write, so its last write is stale
    if (prev > cut) cut = prev;
    if (cut >= 0) begin
      while (written.size() > cut + 1) void'(written.pop_back());
    end
  endfunction

  // An issued direction update: its block's lookup, pred_taken and the issue rule
  function automatic void check_dir_update(dir_update_t upd);
    int    pos;
    string diff;
    // Two blocks can share start and snapshot: the first two blocks after a redirect use the
    // same history, and a block cut to nothing by a trap is fetched again after mret. Of those,
    // the oldest whose directions the update carries and whose lookup makes it due is taken,
    // else the oldest with those directions, else the oldest.
    pos = -1;
    for (int pass = 0; pass < 3 && pos < 0; pass++) begin
      foreach (written[i]) begin
        if (written[i].start != upd.start || written[i].snap != upd.snap) continue;
        if (pass < 2 && written[i].dir.taken != upd.pred_taken) continue;
        if (pass == 0 && !dir_update_due(upd.cond, upd.taken, written[i].dir)) continue;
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
      return;
    end
    repeat (pos) void'(written.pop_front());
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
        fold_armed = 1'b1;
        fold_armed_cycle = cycle;
        update_history <= '0;
      end else begin
        // Updates the lookups in this cycle's P2 could see
        while (pending.size() > 0 && pending[0].cycle <= cycle - longint'(UPDATE_SEEN_AFTER)) begin
          model.apply_dir(pending[0].dir);
          model.apply_btb(pending[0].btb);
          model.apply_ind(pending[0].ind);
          pending.pop_front();
        end

        if (i_l0_write.valid === 1'b1) check_l0_write(i_l0_write);

        for (int k = 0; k < 2; k++) begin
          if (i_p2_pred[k].valid) begin
            written_t rec;
            // Bit j of the history is the cycle c-1-j: the read at c-2 or the write at c-2
            if (update_history[1] || update_history[2]) begin
              busy_lookups++;
              $error("[pred_mon] block %h looked up while an update held the tables",
                     i_p2_pred[k].start);
            end
            foreach (recent_start[i]) begin
              if (recent_start[i] == i_p2_pred[k].start) same_row++;
            end
            check_block(
                k, i_p2_pred[k], model.lookup(
                i_p2.start[k], i_p2_pred[k].snap, i_p2.clear_slots[k], i_pred_enable, i_ras_top));
            if (k == 0 && fold_armed) begin
              check_folds(i_p2_pred[k]);
              fold_armed = 1'b0;
            end
            rec.seq = write_seq++;
            rec.idx = i_wr_idx;
            rec.idx.pos = 1'(k);
            rec.start = i_p2_pred[k].start;
            rec.snap = i_p2_pred[k].snap;
            rec.dir = i_p2_pred[k].dir;
            written.push_back(rec);
            if (written.size() > WRITTEN_KEEP) void'(written.pop_front());
          end
        end

        // Redirects after this cycle's write, which is younger than any block they name
        if (i_redirect.valid) begin
          drop_younger(i_redirect.ftq);
          if (i_redirect.src == SRC_BE) begin
            fold_armed = 1'b1;
            fold_armed_cycle = cycle;
          end else begin
            fold_armed = 1'b0;
          end
        end

        if (i_dir_upd.valid) check_dir_update(i_dir_upd);

        // Record this cycle's updates
        if (i_dir_upd.valid || i_btb_upd.valid || i_ind_upd.valid) begin
          update_rec_t rec;
          rec.cycle = cycle;
          rec.dir   = i_dir_upd;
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
    compared   = compares;
    mismatched = mismatches + fold_mismatches + dir_issue_errors;
    $display("[pred_mon] %0d blocks compared, %0d mismatches, %0d with unwritten long target",
             compares, mismatches, next_unknown);
    $display("[pred_mon] %0d update cycles, %0d lookups right after an update of their row",
             update_cycles, same_row);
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
        "[pred_mon] %0d L0 writes checked (%0d against the FTQ write, %0d against the model, %0d with next unchecked), %0d mismatches",
        l0_checks, l0_from_ftq, l0_from_model, l0_next_unchecked, l0_mismatches);
    if (compares > 0 && l0_checks == 0)
      $error("[pred_mon] blocks were predicted but no L0 write was checked");
    if (compares > 0 && fold_checks == 0)
      $error("[pred_mon] blocks were predicted but no restart folds were checked");
    if (model.dir_updates > 0 && dir_issue_checks == 0)
      $error("[pred_mon] direction updates were applied but none was checked");
  endfunction

endmodule
