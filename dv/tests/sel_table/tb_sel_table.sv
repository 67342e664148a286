// Select table testbench: P2 and update-queue writes against lookups, restart reads and restart
// pairs, driven as lk_hist and lk_bp_sel drive them, every result checked against the last write

module tb_sel_table;
  import lk_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int BANK_W = 3;
  localparam int KEY_W = SEL_TABLE_W + SEL_IDX_W;
  localparam int KEYS = 1 << KEY_W;
  localparam int ENTRY_W = $bits(sel_entry_t);
  localparam int RANDOM_CYCLES = 40000;
  localparam int POOL = 96;
  localparam int MAX_REPORTS = 10;
  localparam logic [BANK_W-1:0] CASE_BANK = BANK_W'(2);

  // Fewer would mean the traffic went wrong, not that the table is right
  localparam int MIN_CHECKS = 30000;
  localparam int MIN_WRITTEN_CHECKS = 10000;
  localparam int MIN_HOLD_CYCLES = 1000;
  localparam int MIN_HELD_LOOKUPS = 500;
  localparam int MIN_RESTART_PAIRS = 1000;
  localparam int MIN_SAME_KEY_WRITES = 50;
  localparam int MIN_UPD_WAITS = 100;

  logic             clk;
  logic             rst_n;
  logic       [1:0] rd_valid;
  sel_key_t   [1:0] rd_key;
  sel_entry_t [1:0] rd_entry;
  sel_write_t       write;
  sel_write_t       upd;
  walk_t            walk;
  logic             hold;

  lk_bp_sel_table u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_rd_valid(rd_valid),
      .i_rd_key  (rd_key),
      .o_rd_entry(rd_entry),
      .i_write   (write),
      .i_upd     (upd),
      .i_walk    (walk),
      .o_hold    (hold)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // Reference: the last write to every key, zero after the walk
  sel_entry_t       written         [KEYS];
  bit               ever_written    [KEYS];

  // Lookups of the last cycle and their expected results
  logic       [1:0] expect_valid;
  sel_key_t   [1:0] expect_key;
  sel_entry_t [1:0] expect_entry;
  bit         [1:0] expect_written;

  // Lookups in P1 and P2, each good for one P2 write, and the restart read of the last cycle
  bit               in_p1;
  bit               in_p2;
  bit               restart_r;

  sel_key_t         pool            [POOL];

  int               errors;
  int               checks;
  int               written_checks;
  int               hold_cycles;
  int               held_lookups;
  int               restart_pairs;
  int               same_key_writes;
  int               p2_writes;
  int               upd_writes;
  int               upd_waits;

  // The update queue's select writes wait in order while the hold is set
  sel_key_t         upd_queue       [   $];

  // One cycle's intent. The driver drops what the contract forbids.
  typedef struct {
    bit       redirect;
    sel_key_t restart_key;
    bit       lookup;
    bit       second;
    sel_key_t key0;
    sel_key_t key1;
    bit       p2_write;
    sel_key_t write_key;
    bit       upd_write;
    sel_key_t upd_key;
  } intent_t;

  function automatic sel_entry_t random_entry();
    sel_entry_t entry;
    entry = sel_entry_t'(ENTRY_W'({$urandom(), $urandom()}));
    entry.code = sel_code_e'($urandom_range(6));
    return entry;
  endfunction

  function automatic sel_key_t key_in_bank(input logic [BANK_W-1:0] bank, input int number);
    sel_key_t key;
    key.table_id = SEL_TABLE_W'(number);
    key.row = {(SEL_IDX_W - BANK_W)'(number >> SEL_TABLE_W), bank};
    return key;
  endfunction

  function automatic sel_key_t random_key();
    if ($urandom_range(3) == 0) return sel_key_t'(KEY_W'($urandom()));
    return pool[$urandom_range(POOL-1)];
  endfunction

  function automatic void shortfall(input string what, input int count, input int least);
    if (count >= least) return;
    errors++;
    $error("only %0d %s, at least %0d expected", count, what, least);
  endfunction

  // Results of the lookups of the last cycle
  task automatic check_results();
    for (int k = 0; k < 2; k++) begin
      if (!expect_valid[k]) continue;
      checks++;
      if (expect_written[k]) written_checks++;
      if (rd_entry[k] !== expect_entry[k]) begin
        errors++;
        if (errors <= MAX_REPORTS) begin
          $error("copy %0d key %h read %h, expected %h", k, expect_key[k], rd_entry[k],
                 expect_entry[k]);
        end
      end
    end
  endtask

  // One cycle at the inputs. A redirect wins over the restart pair and drops the pairs in P1 and
  // P2 with their writes. Only the restart read and restart pair go past the hold.
  task automatic drive(input intent_t want);
    bit pair;
    bit normal;

    @(negedge clk);
    check_results();
    if (hold) hold_cycles++;

    rd_valid = '0;
    rd_key   = '0;
    write    = '0;
    upd      = '0;
    pair     = restart_r && !want.redirect;
    normal   = !want.redirect && !pair && want.lookup && !hold;
    if (!want.redirect && !pair && want.lookup && hold) held_lookups++;

    if (want.redirect) begin
      rd_valid[0] = 1'b1;
      rd_key[0]   = want.restart_key;
    end else if (pair || normal) begin
      rd_valid = {want.second, 1'b1};
      rd_key   = {want.key1, want.key0};
      if (pair) restart_pairs++;
    end

    for (int k = 0; k < 2; k++) begin
      expect_valid[k]   = rd_valid[k];
      expect_key[k]     = rd_key[k];
      expect_entry[k]   = written[rd_key[k]];
      expect_written[k] = ever_written[rd_key[k]];
    end

    if (want.upd_write) upd_queue.push_back(want.upd_key);
    if ((upd_queue.size() != 0) && hold) upd_waits++;
    if ((upd_queue.size() != 0) && !hold) begin
      upd.valid = 1'b1;
      upd.key   = upd_queue.pop_front();
      upd.entry = random_entry();
      upd_writes++;
    end
    if (want.p2_write && in_p2 && !want.redirect) begin
      write.valid = 1'b1;
      write.key   = want.write_key;
      write.entry = random_entry();
      p2_writes++;
    end

    // On one key the P2 write is kept
    if (upd.valid) begin
      written[upd.key] = upd.entry;
      ever_written[upd.key] = 1'b1;
    end
    if (write.valid) begin
      if (upd.valid && (upd.key == write.key)) same_key_writes++;
      written[write.key] = write.entry;
      ever_written[write.key] = 1'b1;
    end

    in_p2 = in_p1 && !want.redirect;
    in_p1 = pair || normal;
    restart_r = want.redirect;
  endtask

  task automatic idle(input int cycles);
    intent_t none;
    none = '{default: '0};
    repeat (cycles) drive(none);
  endtask

  // One-block fills keyed to one bank while every lookup reads that bank under another key. In
  // the cycle the buffer reaches two entries, with a third incoming, P2 and the update queue each
  // write, and a back-end redirect follows in the next cycle. Its restart read and restart pair
  // read the same bank. With late set, the fills and update-queue writes go on for one more
  // cycle and the redirect comes a cycle later.
  task automatic fills_then_redirect(input bit late);
    intent_t want;
    int      fill;
    int      other;
    int      redirect_at;

    fill        = 0;
    other       = 100;
    redirect_at = late ? 7 : 6;
    for (int cycle = 0; cycle <= redirect_at + 1; cycle++) begin
      want = '{default: '0};
      if (cycle < redirect_at) begin
        want.lookup = 1'b1;
        want.key0   = key_in_bank(CASE_BANK, other++);
      end
      if (cycle >= 2 && cycle < redirect_at) begin
        want.p2_write  = 1'b1;
        want.write_key = key_in_bank(CASE_BANK, fill++);
      end
      if (cycle >= 5 && cycle < redirect_at) begin
        want.upd_write = 1'b1;
        want.upd_key   = key_in_bank(CASE_BANK, 50 + cycle);
      end
      if (cycle == redirect_at) begin
        want.redirect    = 1'b1;
        want.restart_key = key_in_bank(CASE_BANK, other++);
      end
      if (cycle == redirect_at + 1) begin
        want.second = 1'b1;
        want.key0   = key_in_bank(CASE_BANK, other++);
        want.key1   = key_in_bank(CASE_BANK, other++);
      end
      drive(want);
    end

    // The restart pair must meet a waiting write of the bank it holds
    #1;
    if (!(u_dut.cand_valid[CASE_BANK] && u_dut.bank_busy[CASE_BANK])) begin
      errors++;
      $error("the restart pair of the directed case does not hold bank %0d", CASE_BANK);
    end
    $display("[tb_sel_table] directed case: restart pair meets %0d buffered writes, hold %0d",
             u_dut.pend_count, hold);
  endtask

  task automatic random_cycle();
    intent_t want;
    want             = '{default: '0};
    want.redirect    = $urandom_range(99) < 4;
    want.restart_key = random_key();
    want.lookup      = $urandom_range(99) < 85;
    want.second      = $urandom_range(99) < 60;
    want.key0        = random_key();
    want.key1        = random_key();
    want.p2_write    = $urandom_range(99) < 60;
    want.write_key   = random_key();
    want.upd_write   = $urandom_range(99) < 25;
    want.upd_key     = ($urandom_range(3) == 0) ? want.write_key : random_key();
    drive(want);
  endtask

  initial begin
    errors          = 0;
    checks          = 0;
    written_checks  = 0;
    hold_cycles     = 0;
    held_lookups    = 0;
    restart_pairs   = 0;
    same_key_writes = 0;
    p2_writes       = 0;
    upd_writes      = 0;
    upd_waits       = 0;
    in_p1           = 1'b0;
    in_p2           = 1'b0;
    restart_r       = 1'b0;
    expect_valid    = '0;
    foreach (written[i]) begin
      written[i] = '0;
      ever_written[i] = 1'b0;
    end
    // Most keys in two banks, so that lookups often keep writes waiting
    foreach (pool[i]) begin
      pool[i] = sel_key_t'(KEY_W'($urandom()));
      if (i % 4 < 2) pool[i].row[BANK_W-1:0] = CASE_BANK;
      else if (i % 4 == 2) pool[i].row[BANK_W-1:0] = BANK_W'(5);
    end

    rst_n    = 1'b0;
    rd_valid = '0;
    rd_key   = '0;
    write    = '0;
    upd      = '0;
    walk     = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Walk over every row, with no access
    for (int row = 0; row < WALK_ROWS; row++) begin
      walk.valid = 1'b1;
      walk.row   = WALK_ROW_W'(row);
      @(negedge clk);
    end
    walk = '0;
    idle(4);

    fills_then_redirect($test$plusargs("LATE_REDIRECT"));
    idle(20);

    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) random_cycle();
    idle(20);

    $display("[tb_sel_table] %0d checks (%0d of written keys), %0d errors", checks, written_checks,
             errors);
    $display("[tb_sel_table] %0d P2 writes, %0d update-queue writes, %0d on one key in one cycle",
             p2_writes, upd_writes, same_key_writes);
    $display("[tb_sel_table] %0d cycles an update-queue write waited on the hold", upd_waits);
    $display("[tb_sel_table] %0d hold cycles, %0d lookups held, %0d restart pairs", hold_cycles,
             held_lookups, restart_pairs);
    shortfall("checks", checks, MIN_CHECKS);
    shortfall("checks of written keys", written_checks, MIN_WRITTEN_CHECKS);
    shortfall("hold cycles", hold_cycles, MIN_HOLD_CYCLES);
    shortfall("lookups held", held_lookups, MIN_HELD_LOOKUPS);
    shortfall("restart pairs", restart_pairs, MIN_RESTART_PAIRS);
    shortfall("P2 and update-queue writes on one key in one cycle", same_key_writes,
              MIN_SAME_KEY_WRITES);
    shortfall("cycles an update-queue write waited on the hold", upd_waits, MIN_UPD_WAITS);
    if (errors == 0) $display("[tb_sel_table] every read matched and every count was met");
    $finish;
  end

endmodule
