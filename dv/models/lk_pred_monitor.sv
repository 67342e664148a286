// Checks every block written into the FTQ against the predictor reference model
module lk_pred_monitor
  import lk_pkg::*;
  import lk_pred_model::*;
#(
    parameter int PRINT_MAX = 5
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input pred_block_t [1:0] i_p2_pred,
    input p0_lookup_t        i_p2,
    input logic              i_pred_enable,
    input ras_top_t          i_ras_top,
    input dir_update_t       i_dir_upd,
    input btb_update_t       i_btb_upd,
    input ind_update_t       i_ind_upd,
    input l0_write_t         i_l0_write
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

  pred_tables        model;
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
    text = {text, " ctr="};
    for (int s = 0; s < SLOTS; s++) text = {text, $sformatf("%0d", blk.ctr[s])};
    return text;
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
    if (seen.ctr != exp.ctr) diff = {diff, " ctr"};
    if (seen.btb_hit != exp.btb_hit) diff = {diff, " btb_hit"};
    if (exp.btb_hit && seen.btb_way != exp.btb_way) diff = {diff, " btb_way"};
    if (seen.ind_hit != exp.ind_hit) diff = {diff, " ind_hit"};
    field_checks += 12;
    compares++;
    if (!want.next_known) next_unknown++;
    if (diff != "") begin
      mismatches++;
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
  // otherwise the model's prediction of the block in P2. A P2 block that is not written has no
  // snapshot on these ports, so its next start is left unchecked when it comes from the
  // indirect table.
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
      model_pred = model.lookup(i_p2.start[0], '0, i_p2.clear_slots[0], i_pred_enable, i_ras_top);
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

  initial
    forever begin
      @(posedge i_clk);
      cycle <= cycle + 1;
      if (!i_rst_n) begin
        model.reset();
        pending.delete();
        recent_start.delete();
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
          end
        end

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

  task automatic report(output int unsigned compared, output int unsigned mismatched);
    compared   = compares;
    mismatched = mismatches;
    $display("[pred_mon] %0d blocks compared, %0d mismatches, %0d with unwritten long target",
             compares, mismatches, next_unknown);
    $display("[pred_mon] %0d update cycles, %0d lookups right after an update of their row",
             update_cycles, same_row);
    $display(
        "[pred_mon] applied: %0d direction, %0d target merges, %0d allocations (%0d victims), %0d indirect",
        model.dir_updates, model.btb_merges, model.btb_allocs, model.btb_victims,
        model.ind_updates);
    $display(
        "[pred_mon] %0d L0 writes checked (%0d against the FTQ write, %0d against the model, %0d with next unchecked), %0d mismatches",
        l0_checks, l0_from_ftq, l0_from_model, l0_next_unchecked, l0_mismatches);
    if (compares > 0 && l0_checks == 0)
      $error("[pred_mon] blocks were predicted but no L0 write was checked");
  endtask

endmodule
