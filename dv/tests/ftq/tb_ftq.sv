// FTQ unit testbench with pairs: random one- and two-block P2 writes, redirects at
// either position, restarts, fetch, align reads and actual slots, and retires of up
// to two blocks a cycle, checked against a block-level model of the queue
module tb_ftq;
  import lk_pkg::*;

  localparam int CYCLES = 60000;
  localparam int RESET_CYCLES = 4;
  localparam int STALL_LEVEL = FTQ_ENTRIES - 3;
  localparam int PRINT_MAX = 10;

  // Minimum activity for a passing run
  localparam int MIN_PAIRS = 3000;
  localparam int MIN_SECOND_MOVES = 1000;
  localparam int MIN_REDIRECT_POS1 = 200;
  localparam int MIN_REDIRECT_POS0_PAIR = 200;
  localparam int MIN_ALT_HITS = 50;
  localparam int MIN_RECOVERY_CHECKS = 1000;

  typedef struct {
    int                               entry;
    bit                               pos;
    pred_block_t                      pred;
    bit                               retired;
    bit                               seen;
    logic [SLOTS-1:0]                 known;
    slot_type_e [SLOTS-1:0]           types;
    logic [SLOTS-1:0][NEAR_OFF_W-1:0] offsets;
    bit                               long_valid;
    pc_t                              long_target;
    slot_t                            long_slot;
    bit                               cut;
    bit                               cut_exec;
    bit                               cut_taken;
    slot_t                            cut_slot;
    pc_t                              cut_next;
  } blk_t;

  logic                clk;
  logic                rst_n;

  pred_block_t   [1:0] p2_pred;
  ftq_idx_t            wr_idx;
  logic                stall;
  logic                restart_ok;
  ftq_recover_t        hist_rd;
  retire_block_t [1:0] retire;
  logic                retire_ready;
  redirect_t           redirect;
  restart_t            restart;
  fetch_req_t          fetch_req;
  logic                fetch_ready;
  probe_t              probe;
  logic                probe_ready;
  ftq_idx_t      [1:0] align_rd_idx;
  ftq_pred_t     [1:0] align_rd;
  align_actual_t [1:0] align_actual;
  logic                retire_valid;
  ftq_idx_t            retire_ftq;

  initial clk = 1'b0;
  always #1 clk = !clk;

  lk_ftq u_ftq (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_p2_pred        (p2_pred),
      .o_wr_idx         (wr_idx),
      .o_stall          (stall),
      .o_restart_ok     (restart_ok),
      .o_hist_rd        (hist_rd),
      .o_retire         (retire),
      .i_retire_ready   (retire_ready),
      .i_redirect       (redirect),
      .i_restart        (restart),
      .i_prefetch_enable(1'b1),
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

  // Model: live blocks oldest first, the kept youngest moved block, fetched entries
  blk_t q[$];
  blk_t kept;
  bit kept_valid;
  bit fetched[FTQ_ENTRIES];
  int wr_entry;
  bit restart_pending;
  bit restart_block_pending;

  // Stimulus of the current cycle, as the model sees it at the next edge
  bit drv_redirect;
  int drv_named;
  bit drv_restart;
  bit drv_bad;
  bit drv_p2;
  bit drv_retire;
  int drv_retire_idx;
  bit drv_actual;
  int drv_actual_entry;
  bit rec_due;
  ftq_idx_t rec_idx;

  int errors;
  int cycle;
  int pairs;
  int singles;
  int moves;
  int second_moves;
  int redirect_pos1;
  int redirect_pos0_pair;
  int alt_hits;
  int recovery_checks;
  int fetches;
  int align_checks;

  // Cycles traced, set by +trace_from and +trace_to
  int trace_from = -1;
  int trace_to = -1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= PRINT_MAX) $error("[tb_ftq] cycle %0d: %s", cycle, msg);
  endfunction

  function automatic pred_block_t random_pred();
    logic [$bits(pred_block_t)-1:0] bits;
    pred_block_t pred;
    for (int i = 0; i < $bits(pred_block_t); i += 32) bits[i+:32] = $urandom();
    pred = bits;
    pred.valid = 1'b1;
    pred.start[0] = 1'b0;
    pred.nslots = SLOT_CNT_W'($urandom_range(1, SLOTS));
    return pred;
  endfunction

  // Entries the queue holds: every live block's entry and the kept one
  function automatic int occupancy();
    bit used  [FTQ_ENTRIES];
    int n = 0;
    foreach (used[e]) used[e] = 0;
    foreach (q[i]) used[q[i].entry] = 1;
    if (kept_valid) used[kept.entry] = 1;
    foreach (used[e]) n += used[e];
    return n;
  endfunction

  function automatic int find(int entry, bit pos);
    foreach (q[i]) if (q[i].entry == entry && q[i].pos == pos) return i;
    return -1;
  endfunction

  function automatic bit has_second(int entry);
    return find(entry, 1) >= 0;
  endfunction

  function automatic int first_unfetched();
    foreach (q[i]) if (!fetched[q[i].entry]) return i;
    return -1;
  endfunction

  function automatic int youngest_retired();
    int idx = -1;
    foreach (q[i]) if (q[i].retired) idx = i;
    return idx;
  endfunction

  // Exit of a block as the recovery view sees it
  function automatic bit exit_valid_of(blk_t b);
    return b.cut ? (b.cut_exec && b.cut_taken) : b.pred.exit_valid;
  endfunction

  function automatic slot_t exit_slot_of(blk_t b);
    return b.cut ? b.cut_slot : b.pred.exit_slot;
  endfunction

  function automatic slot_type_e [SLOTS-1:0] types_of(blk_t b);
    slot_type_e [SLOTS-1:0] types;
    for (int i = 0; i < SLOTS; i++)
    types[i] = (b.seen && b.known[i]) ? b.types[i] : b.pred.types[i];
    return types;
  endfunction

  function automatic retire_block_t expect_retire(blk_t b);
    retire_block_t r;
    r = '0;
    r.valid = 1'b1;
    r.ftq = '{entry: FTQ_ENTRY_W'(b.entry), pos: b.pos};
    r.start = b.pred.start;
    r.pred_types = b.pred.types;
    r.pred_dir = b.pred.dir;
    r.btb_hit = b.pred.btb_hit;
    r.btb_way = b.pred.btb_way;
    r.ind_hit = b.pred.ind_hit;
    r.pred_second_target = b.pred.second_target;
    r.snap = b.pred.snap;
    r.alt = b.pred.alt;
    r.alt_hit = b.pred.alt.valid && b.cut && b.cut_exec && (b.cut_slot == b.pred.alt.slot) &&
        (b.cut_taken == b.pred.alt.taken);
    r.pred_exit_valid = b.pred.exit_valid;
    r.pred_exit_slot = b.pred.exit_slot;
    r.pred_next = b.pred.next;
    r.known = b.seen ? b.known : '0;
    r.types = types_of(b);
    r.offsets = b.offsets;
    r.long_valid = b.seen && b.long_valid;
    r.long_target = b.long_target;
    r.long_slot = b.long_slot;
    if (b.cut) begin
      r.exit_valid = b.cut_exec;
      r.exit_slot = b.cut_slot;
      r.exit_taken = b.cut_exec && b.cut_taken;
      r.next = b.cut_next;
      r.nslots = b.cut_exec ? SLOT_CNT_W'(b.cut_slot) + 1'b1 : SLOT_CNT_W'(b.cut_slot);
    end else begin
      r.exit_valid = b.pred.exit_valid;
      r.exit_slot = b.pred.exit_slot;
      r.exit_taken = b.pred.exit_valid;
      r.next = b.pred.next;
      r.nslots = b.pred.nslots;
    end
    return r;
  endfunction

  // Fields that hold no meaning are not compared: offsets of unknown slots, a
  // long target without long_valid
  function automatic void check_retire(int k, retire_block_t got, retire_block_t want);
    for (int i = 0; i < SLOTS; i++) begin
      if (!want.known[i]) begin
        got.offsets[i]  = '0;
        want.offsets[i] = '0;
      end
    end
    if (!want.long_valid) begin
      got.long_target  = '0;
      got.long_slot    = '0;
      want.long_target = '0;
      want.long_slot   = '0;
    end
    if (got !== want) begin
      string diff;
      diff = "";
      if (got.ftq !== want.ftq) diff = {diff, " ftq"};
      if (got.start !== want.start) diff = {diff, " start"};
      if (got.nslots !== want.nslots) diff = {diff, " nslots"};
      if (got.pred_types !== want.pred_types) diff = {diff, " pred_types"};
      if (got.pred_dir !== want.pred_dir) diff = {diff, " pred_dir"};
      if ({got.btb_hit, got.btb_way, got.ind_hit} !== {want.btb_hit, want.btb_way, want.ind_hit})
        diff = {diff, " hits"};
      if (got.pred_second_target !== want.pred_second_target) diff = {diff, " second_target"};
      if (got.snap !== want.snap) diff = {diff, " snap"};
      if (got.alt !== want.alt) diff = {diff, " alt"};
      if (got.alt_hit !== want.alt_hit) diff = {diff, " alt_hit"};
      if ({got.pred_exit_valid, got.pred_exit_slot, got.pred_next} !==
          {want.pred_exit_valid, want.pred_exit_slot, want.pred_next})
        diff = {diff, " pred_exit"};
      if (got.known !== want.known) diff = {diff, $sformatf(" known %h/%h", got.known, want.known)};
      if (got.types !== want.types) diff = {diff, " types"};
      if (got.offsets !== want.offsets) diff = {diff, " offsets"};
      if ({got.long_valid, got.long_target, got.long_slot} !==
          {want.long_valid, want.long_target, want.long_slot})
        diff = {diff, " long"};
      if ({got.exit_valid, got.exit_slot, got.exit_taken, got.next} !==
          {want.exit_valid, want.exit_slot, want.exit_taken, want.next})
        diff = {
          diff,
          $sformatf(
              " exit %0b/%0d/%0b/%h want %0b/%0d/%0b/%h",
              got.exit_valid,
              got.exit_slot,
              got.exit_taken,
              got.next,
              want.exit_valid,
              want.exit_slot,
              want.exit_taken,
              want.next
          )
        };
      fail($sformatf(
           "retire %0d of block %0d.%0d differs in%s", k, want.ftq.entry, want.ftq.pos, diff));
    end
  endfunction

  // Stimulus, driven between edges
  task automatic drive();
    int   idx;
    int   lo;
    blk_t b;

    p2_pred = '0;
    redirect = '0;
    restart = '0;
    retire_valid = 1'b0;
    retire_ftq = '0;
    align_actual = '0;
    drv_redirect = 0;
    drv_restart = 0;
    drv_bad = 0;
    drv_p2 = 0;
    drv_retire = 0;
    drv_actual = 0;
    fetch_ready = ($urandom_range(0, 3) != 0);
    probe_ready = ($urandom_range(0, 1) != 0);
    retire_ready = ($urandom_range(0, 9) < 7);

    // Back-end retire of the youngest block with every instruction done
    if (q.size() > 0 && $urandom_range(0, 3) == 0) begin
      lo = youngest_retired();
      if (lo < 0) lo = 0;
      idx = $urandom_range(lo, lo + 4);
      if (idx < q.size() && fetched[q[idx].entry]) begin
        drv_retire = 1;
        drv_retire_idx = idx;
        retire_valid = 1'b1;
        retire_ftq = '{entry: FTQ_ENTRY_W'(q[idx].entry), pos: q[idx].pos};
      end
    end

    // Redirect at a fetched block no older than the youngest retired one, or at the
    // kept block when nothing retired waits
    if ($urandom_range(0, 29) == 0) begin
      lo = youngest_retired();
      if (lo < 0 && kept_valid && !drv_retire && $urandom_range(0, 3) == 0) begin
        drv_redirect = 1;
        drv_named = -1;
      end else if (q.size() > 0) begin
        if (lo < 0) lo = 0;
        idx = $urandom_range(lo, q.size() - 1);
        if (fetched[q[idx].entry] && (!drv_retire || drv_retire_idx <= idx)) begin
          drv_redirect = 1;
          drv_named = idx;
        end
      end
      if (drv_redirect) begin
        b = (drv_named < 0) ? kept : q[drv_named];

        redirect.valid = 1'b1;
        redirect.ftq = '{entry: FTQ_ENTRY_W'(b.entry), pos: b.pos};
        redirect.slot = ($urandom_range(0, 1) != 0) ? b.pred.alt.slot : slot_t'($urandom());
        redirect.taken = ($urandom_range(0, 1) != 0) ? b.pred.alt.taken : 1'($urandom());
        redirect.target = XLEN'({$urandom(), $urandom()}) & XLEN'({PC_W{1'b1}});
        redirect.target[0] = 1'b0;
        case ($urandom_range(
            0, 5
        ))
          0, 1: begin
            redirect.src  = SRC_BE;
            redirect.kind = RD_BRANCH;
          end
          2: begin
            redirect.src   = SRC_BE;
            redirect.kind  = RD_TRAP;
            redirect.after = 1'($urandom());
          end
          3: begin
            redirect.src  = SRC_BE;
            redirect.kind = RD_FENCE_I;
          end
          default: begin
            redirect.src     = ($urandom_range(0, 1) != 0) ? SRC_ALIGN : SRC_DEC;
            redirect.kind    = RD_BRANCH;
            redirect.refetch = ($urandom_range(0, 3) == 0);
          end
        endcase
      end
    end

    // Restart with the redirect, or later once an entry is free
    if (drv_redirect || restart_pending) begin
      int after_redirect;
      after_redirect = occupancy();
      if (drv_redirect && drv_named >= 0) begin
        bit used[FTQ_ENTRIES];
        after_redirect = 0;
        foreach (used[e]) used[e] = 0;
        for (int i = 0; i <= drv_named; i++) used[q[i].entry] = 1;
        if (kept_valid) used[kept.entry] = 1;
        foreach (used[e]) after_redirect += used[e];
      end else if (drv_redirect) begin
        after_redirect = 1;
      end
      if (after_redirect < FTQ_ENTRIES) begin
        drv_restart = 1;
        drv_bad = ($urandom_range(0, 9) == 0);
        restart.valid = 1'b1;
        restart.pc = pc_t'({$urandom(), $urandom()}) & ~pc_t'(1);
        restart.bad = drv_bad;
        restart.ftq.entry = drv_redirect ?
            FTQ_ENTRY_W'(((drv_named < 0) ? kept.entry : q[drv_named].entry) + 1) :
            FTQ_ENTRY_W'(wr_entry);
      end
    end

    // P2 write, which a pending restart, a redirect or a restart cycle holds
    if (!drv_redirect && !drv_restart && !restart_pending && occupancy() < STALL_LEVEL &&
        $urandom_range(
            0, 2
        ) != 0) begin
      drv_p2 = 1;
      p2_pred[0] = random_pred();
      if (!restart_block_pending && $urandom_range(0, 2) != 0) p2_pred[1] = random_pred();
    end

    // Actual slots of a fetched entry none of whose blocks retires in this cycle
    if (q.size() > 0 && $urandom_range(0, 1) == 0) begin
      idx = $urandom_range(0, q.size() - 1);
      if (fetched[q[idx].entry] && !q[idx].retired && !(drv_retire && idx <= drv_retire_idx + 1) &&
          !(drv_redirect && drv_named >= 0 && idx > drv_named + 1)) begin
        drv_actual = 1;
        drv_actual_entry = q[idx].entry;
        for (int p = 0; p < 2; p++) begin
          automatic int i = find(q[idx].entry, p);
          if (i >= 0 && !q[i].seen && !q[i].retired && !(drv_retire && i <= drv_retire_idx) &&
              $urandom_range(
                  0, 4
              ) != 0) begin
            align_actual[p].valid = 1'b1;
            align_actual[p].ftq   = '{entry: FTQ_ENTRY_W'(q[i].entry), pos: 1'(p)};
            align_actual[p].known = 16'hffff >> $urandom_range(0, SLOTS);
            for (int s = 0; s < SLOTS; s++) begin
              align_actual[p].types[s]   = slot_type_e'($urandom_range(0, 11));
              align_actual[p].offsets[s] = NEAR_OFF_W'($urandom());
            end
            align_actual[p].long_valid  = 1'($urandom());
            align_actual[p].long_target = pc_t'({$urandom(), $urandom()});
            align_actual[p].long_slot   = slot_t'($urandom());
          end
        end
      end
    end

    // Align reads of held blocks
    for (int k = 0; k < 2; k++) begin
      if (q.size() > 0 && $urandom_range(0, 3) != 0) begin
        idx = $urandom_range(0, q.size() - 1);
        align_rd_idx[k] = '{entry: FTQ_ENTRY_W'(q[idx].entry), pos: q[idx].pos};
      end else begin
        align_rd_idx[k] = ftq_idx_t'($urandom());
      end
    end
  endtask

  // Outputs against the model, then the model's step, at each edge
  task automatic check_and_step();
    int   n;
    int   idx;
    blk_t b;
    bit   expect_fetch;
    int   fi;
    pc_t  trap_next;
    bit   trap_taken;

    // Occupancy outputs
    if (stall !== (occupancy() >= STALL_LEVEL))
      fail($sformatf("stall %0b at %0d entries", stall, occupancy()));

    // Recovery view of last cycle's redirected block
    if (rec_due) begin
      ftq_recover_t want;
      idx = find(rec_idx.entry, rec_idx.pos);
      if (idx >= 0) b = q[idx];
      else b = kept;
      want.start = b.pred.start;
      want.nslots = b.pred.nslots;
      want.types = types_of(b);
      want.exit_valid = exit_valid_of(b);
      want.exit_slot = exit_slot_of(b);
      for (int i = 0; i < SLOTS; i++) want.cond[i] = is_cond(want.types[i]) && (i < want.nslots);
      recovery_checks++;
      if (hist_rd !== want) begin
        fail($sformatf(
             "recovery view of %0d.%0d differs:\n  got  %h\n  want %h",
             rec_idx.entry,
             rec_idx.pos,
             hist_rd,
             want
             ));
      end
    end

    // Align reads
    for (int k = 0; k < 2; k++) begin
      idx = find(align_rd_idx[k].entry, align_rd_idx[k].pos);
      if (idx >= 0) begin
        align_checks++;
        if (!align_rd[k].valid || align_rd[k].start !== q[idx].pred.start ||
            align_rd[k].nslots !== q[idx].pred.nslots ||
            align_rd[k].exit_valid !== q[idx].pred.exit_valid ||
            align_rd[k].exit_slot !== q[idx].pred.exit_slot || align_rd[k].next !== q[idx].pred.next ||
            align_rd[k].ras_op !== q[idx].pred.ras_op || align_rd[k].types !== q[idx].pred.types) begin
          fail($sformatf(
               "align read %0d of block %0d.%0d differs",
               k,
               align_rd_idx[k].entry,
               align_rd_idx[k].pos
               ));
        end
      end else if (align_rd[k].valid && !(kept_valid && align_rd_idx[k].entry == kept.entry)) begin
        fail($sformatf(
             "align read %0d of block %0d.%0d that the queue does not hold",
             k,
             align_rd_idx[k].entry,
             align_rd_idx[k].pos
             ));
      end
    end

    // Fetch: the oldest written entry not yet fetched, whole
    fi = first_unfetched();
    expect_fetch = (fi >= 0) && !drv_redirect && !drv_restart;
    if (fetch_req.valid !== expect_fetch) begin
      fail($sformatf("fetch valid %0b, expected %0b", fetch_req.valid, expect_fetch));
    end else if (expect_fetch) begin
      if (fetch_req.entry != q[fi].entry || fetch_req.blk_valid != {has_second(
              q[fi].entry
          ), 1'b1} || fetch_req.start[0] !== q[fi].pred.start || (has_second(
              q[fi].entry
          ) && fetch_req.start[1] !== q[find(
              q[fi].entry, 1
          )].pred.start)) begin
        fail($sformatf("fetch of entry %0d differs", q[fi].entry));
      end
      if (fetch_ready) begin
        fetched[q[fi].entry] = 1;
        fetches++;
      end
    end

    // Moves to the update queue: the oldest retired blocks, two at most
    n = 0;
    if (q.size() > 0 && q[0].retired) n = (q.size() > 1 && q[1].retired) ? 2 : 1;
    for (int k = 0; k < 2; k++) begin
      if (retire[k].valid !== (k < n)) begin
        fail($sformatf("retire %0d valid %0b, expected %0b", k, retire[k].valid, k < n));
      end else if (k < n) begin
        check_retire(k, retire[k], expect_retire(q[k]));
      end
    end
    if (retire_ready && n > 0) begin
      for (int k = 0; k < n; k++) begin
        kept = q.pop_front();
        kept_valid = 1;
        moves++;
        if (k == 1) second_moves++;
        if (expect_retire(kept).alt_hit) alt_hits++;
      end
    end

    // Retire marks, applied before the redirect
    if (drv_retire) begin
      for (int i = 0; i < q.size(); i++) begin
        if (q[i].entry == retire_ftq.entry && q[i].pos == retire_ftq.pos) begin
          for (int j = 0; j <= i; j++) q[j].retired = 1;
        end
      end
    end

    // Actual slots
    for (int p = 0; p < 2; p++) begin
      if (align_actual[p].valid) begin
        idx = find(align_actual[p].ftq.entry, align_actual[p].ftq.pos);
        if (cycle >= trace_from && cycle <= trace_to)
          $display(
              "  actual %0d.%0d known %h at %0d",
              align_actual[p].ftq.entry,
              align_actual[p].ftq.pos,
              align_actual[p].known,
              idx
          );
        if (idx >= 0) begin
          q[idx].seen = 1;
          q[idx].known = align_actual[p].known;
          q[idx].types = align_actual[p].types;
          q[idx].offsets = align_actual[p].offsets;
          q[idx].long_valid = align_actual[p].long_valid;
          q[idx].long_target = align_actual[p].long_target;
          q[idx].long_slot = align_actual[p].long_slot;
        end
      end
    end

    // Redirect: truncate the named block and drop every younger one
    rec_due = drv_redirect;
    rec_idx = redirect.ftq;
    if (drv_redirect && cycle >= trace_from && cycle <= trace_to) begin
      $display("  redirect src %0d kind %0d slot %0d taken %0b after %0b refetch %0b target %h",
               redirect.src, redirect.kind, redirect.slot, redirect.taken, redirect.after,
               redirect.refetch, redirect.target);
    end
    if (drv_redirect) begin
      idx = find(redirect.ftq.entry, redirect.ftq.pos);
      if (idx >= 0) b = q[idx];
      else b = kept;
      if (redirect.ftq.pos) redirect_pos1++;
      else if (idx >= 0 && has_second(b.entry)) redirect_pos0_pair++;
      trap_next   = b.cut ? b.cut_next : b.pred.next;
      trap_taken  = redirect.after && exit_valid_of(b) && (exit_slot_of(b) == redirect.slot);
      b.cut_exec  = 1;
      b.cut_taken = redirect.taken;
      b.cut_next  = redirect.target[PC_W-1:0];
      if (redirect.src != SRC_BE) begin
        b.cut_exec = !redirect.refetch;
      end else if (redirect.kind == RD_TRAP) begin
        b.cut_exec  = redirect.after;
        b.cut_taken = trap_taken;
        b.cut_next  = trap_next;
      end else if (redirect.kind != RD_BRANCH) begin
        b.cut_taken = 0;
      end
      b.cut = 1;
      b.cut_slot = redirect.slot;
      if (idx >= 0) begin
        q[idx] = b;
        while (q.size() > idx + 1) begin
          fetched[q[$].entry] = 0;
          void'(q.pop_back());
        end
      end else begin
        kept = b;
        foreach (q[i]) fetched[q[i].entry] = 0;
        q.delete();
      end
      fetched[b.entry] = 1;
      wr_entry = (b.entry + 1) % FTQ_ENTRIES;
      restart_pending = 1;
      restart_block_pending = 0;
    end

    // Restart: a placeholder for a faulting one, else the next P2 write is its block
    if (drv_restart) begin
      if (restart_ok !== 1'b1) fail("restart without restart_ok");
      restart_pending   = 0;
      fetched[wr_entry] = 1;
      if (drv_bad) begin
        b = '{default: '0};
        b.entry = wr_entry;
        b.pred.valid = 1'b1;
        b.pred.start = restart.pc;
        b.pred.next = restart.pc;
        q.push_back(b);
        wr_entry = (wr_entry + 1) % FTQ_ENTRIES;
      end else begin
        restart_block_pending = 1;
      end
    end

    // P2 write of one block or a pair
    if (drv_p2 && cycle >= trace_from && cycle <= trace_to)
      $display("  p2 write entry %0d pair %0b", wr_entry, p2_pred[1].valid);
    if (drv_p2) begin
      if (wr_idx.entry != wr_entry)
        fail($sformatf("P2 write to entry %0d, expected %0d", wr_idx.entry, wr_entry));
      for (int p = 0; p < 2; p++) begin
        if (p2_pred[p].valid) begin
          b = '{default: '0};
          b.entry = wr_entry;
          b.pos = p;
          b.pred = p2_pred[p];
          q.push_back(b);
        end
      end
      if (p2_pred[1].valid) pairs++;
      else singles++;
      if (restart_block_pending) restart_block_pending = 0;
      else fetched[wr_entry] = 0;
      wr_entry = (wr_entry + 1) % FTQ_ENTRIES;
    end
  endtask

  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    rst_n = 1'b0;
    p2_pred = '0;
    redirect = '0;
    restart = '0;
    retire_valid = 1'b0;
    retire_ftq = '0;
    retire_ready = 1'b0;
    fetch_ready = 1'b0;
    probe_ready = 1'b0;
    align_actual = '0;
    align_rd_idx = '0;
    kept_valid = 0;
    foreach (fetched[e]) fetched[e] = 0;
    wr_entry = 0;
    restart_pending = 1;
    restart_block_pending = 0;
    rec_due = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    // The FTQ is still in reset in the first cycle with rst_n high
    @(posedge clk);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      @(posedge clk);
      if (cycle >= trace_from && cycle <= trace_to) begin
        $display(
            "T%0d @%0t ret %0d.%0d end %0d.%0d head %0d wr %0d | rd %0b %0d.%0d rs %0b | rt %0b %0d.%0d | mv %0b%0b rdy %0b | p2 %0b%0b | q0 %0d.%0d r%0b n%0d",
            cycle, $time, u_ftq.ret_r.entry, u_ftq.ret_r.pos, u_ftq.ret_end_r.entry,
            u_ftq.ret_end_r.pos, u_ftq.head_r, u_ftq.wr_r, redirect.valid, redirect.ftq.entry,
            redirect.ftq.pos, restart.valid, retire_valid, retire_ftq.entry, retire_ftq.pos,
            retire[1].valid, retire[0].valid, retire_ready, p2_pred[1].valid, p2_pred[0].valid,
            q.size() > 0 ? q[0].entry : -1, q.size() > 0 ? q[0].pos : 0,
            q.size() > 0 ? q[0].retired : 0, q.size());
      end
      check_and_step();
    end

    $display("[tb_ftq] pairs %0d, single blocks %0d, fetches %0d, moves %0d (%0d as second)",
             pairs, singles, fetches, moves, second_moves);
    $display("[tb_ftq] redirects at position 1: %0d, at position 0 of a pair: %0d", redirect_pos1,
             redirect_pos0_pair);
    $display("[tb_ftq] alt_hit moves %0d, recovery checks %0d, align read checks %0d", alt_hits,
             recovery_checks, align_checks);
    if (pairs < MIN_PAIRS) fail($sformatf("only %0d pairs written", pairs));
    if (second_moves < MIN_SECOND_MOVES) fail($sformatf("only %0d second moves", second_moves));
    if (redirect_pos1 < MIN_REDIRECT_POS1)
      fail($sformatf("only %0d redirects at position 1", redirect_pos1));
    if (redirect_pos0_pair < MIN_REDIRECT_POS0_PAIR) begin
      fail($sformatf("only %0d redirects at position 0 of a pair", redirect_pos0_pair));
    end
    if (alt_hits < MIN_ALT_HITS) fail($sformatf("only %0d alt_hit moves", alt_hits));
    if (recovery_checks < MIN_RECOVERY_CHECKS) begin
      fail($sformatf("only %0d recovery checks", recovery_checks));
    end
    if (errors == 0) $display("[tb_ftq] PASS");
    else $display("[tb_ftq] FAIL: %0d errors", errors);
    $finish;
  end

endmodule
