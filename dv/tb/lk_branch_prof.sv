// Per-branch profile of back-end direction mispredictions, printed at the end of a run
module lk_branch_prof
  import lk_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input uop_t          [DEC_WIDTH-1:0] i_uop,
    input logic          [DEC_WIDTH-1:0] i_uop_valid,
    input logic                          i_uop_ready,
    input logic                          i_redirect_valid,
    input be_redirect_t                  i_redirect,
    input pred_block_t   [          1:0] i_p2_pred,
    input ftq_idx_t                      i_wr_idx,
    input retire_block_t [          1:0] i_retire,
    input logic                          i_retire_ready
);

  typedef logic [PC_W-1:0] addr_t;
  typedef logic [$bits(ftq_idx_t)+$bits(slot_t)-1:0] slot_key_t;

  typedef struct {
    longint mispredicts;
    longint executed;
    longint by_provider[TAGE_TABLES+1];
  } branch_t;

  typedef struct {
    addr_t     start;
    dir_pred_t dir;
  } written_t;

  typedef struct {
    addr_t pc;
    bit    cond;
  } delivered_t;

  string prog_name;
  int top_count;
  bit trace;
  logic [PC_W-1:0] trace_start;

  // Keyed by the address of a branch's last halfword, as slots are
  branch_t branches[addr_t];
  addr_t pc_of[addr_t];
  written_t written[ftq_idx_t];
  delivered_t delivered[slot_key_t];
  longint unmatched;
  slot_key_t named;
  bit named_cond;

  initial begin
    prog_name = "unknown";
    top_count = 20;
    void'($value$plusargs("PROG=%s", prog_name));
    void'($value$plusargs("PROF_TOP=%d", top_count));
    trace = $test$plusargs("PROF_TRACE");
    trace_start = '0;
    void'($value$plusargs("PROF_BLOCK=%h", trace_start));
    unmatched = 0;
  end

  function automatic bit raw_is_cond(logic [31:0] raw, logic rvc);
    if (rvc) return raw[1:0] == 2'b01 && raw[15:14] == 2'b11;
    return raw[6:0] == 7'b1100011;
  endfunction

  function automatic branch_t fresh();
    branch_t b;
    b.mispredicts = 0;
    b.executed = 0;
    foreach (b.by_provider[t]) b.by_provider[t] = 0;
    return b;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Blocks written into the FTQ
      for (int k = 0; k < 2; k++) begin
        if (i_p2_pred[k].valid) begin
          ftq_idx_t idx;
          idx = i_wr_idx;
          idx.pos = 1'(k);
          written[idx] = '{i_p2_pred[k].start, i_p2_pred[k].dir};
        end
      end

      // Delivered micro-ops name the instruction behind each slot
      if (i_uop_ready) begin
        for (int lane = 0; lane < DEC_WIDTH; lane++) begin
          if (i_uop_valid[lane]) begin
            addr_t pc;
            addr_t last;
            slot_key_t key;
            pc = addr_t'(i_uop[lane].pc);
            last = pc + (i_uop[lane].rvc ? addr_t'(0) : addr_t'(2));
            key = {i_uop[lane].ftq, i_uop[lane].slot};
            pc_of[last] = pc;
            delivered[key] = '{pc, raw_is_cond(i_uop[lane].raw, i_uop[lane].rvc)};
          end
        end
      end

      // Conditional branches the back end found mispredicted
      named = {i_redirect.ftq, i_redirect.slot};
      named_cond = delivered.exists(named) ? delivered[named].cond : 1'b0;
      if (i_redirect_valid && i_redirect.kind == RD_BRANCH && named_cond) begin
        if (!written.exists(i_redirect.ftq)) begin
          unmatched++;
        end else begin
          written_t w;
          addr_t last;
          int provider;
          w = written[i_redirect.ftq];
          last = w.start + addr_t'({i_redirect.slot, 1'b0});
          provider = int'(w.dir.provider[i_redirect.slot]);
          if (!branches.exists(last)) branches[last] = fresh();
          branches[last].mispredicts++;
          if (provider <= TAGE_TABLES) branches[last].by_provider[provider]++;
          if (trace)
            $display(
                "tb_ifu: PROF %0t pc %h taken %0b provider %0d ctr %0d alt %0b tag_hit %b u %h",
                $time,
                delivered[named].pc,
                i_redirect.taken,
                provider,
                w.dir.prov_ctr[i_redirect.slot],
                w.dir.alt_taken[i_redirect.slot],
                w.dir.tag_hit,
                w.dir.u
            );
        end
      end

      // Executed conditional slots of the blocks taken by the update queue
      if (i_retire_ready && i_retire[0].valid) begin
        for (int k = 0; k < 2; k++) begin
          if (i_retire[k].valid) begin
            if (i_retire[k].start == trace_start)
              $display(
                  "tb_ifu: PROF %0t block %h exit %0b %0d %0b taken %h provider %h ctr %h alt %h hit %b u %h idx %h tag %h tag2 %h phist %h",
                  $time,
                  trace_start,
                  i_retire[k].exit_valid,
                  i_retire[k].exit_slot,
                  i_retire[k].exit_taken,
                  i_retire[k].pred_dir.taken,
                  i_retire[k].pred_dir.provider,
                  i_retire[k].pred_dir.prov_ctr,
                  i_retire[k].pred_dir.alt_taken,
                  i_retire[k].pred_dir.tag_hit,
                  i_retire[k].pred_dir.u,
                  i_retire[k].snap.fold_idx,
                  i_retire[k].snap.fold_tag,
                  i_retire[k].snap.fold_tag2,
                  i_retire[k].snap.phist
              );
            for (int i = 0; i < SLOTS; i++) begin
              slot_type_e kind;
              bit executed;
              addr_t last;
              kind = i_retire[k].known[i] ? i_retire[k].types[i] : i_retire[k].pred_types[i];
              executed = i_retire[k].exit_valid ? (slot_t'(i) <= i_retire[k].exit_slot) :
                  (SLOT_CNT_W'(i) < i_retire[k].nslots);
              if (executed && is_cond(kind)) begin
                last = i_retire[k].start + addr_t'(2 * i);
                if (!branches.exists(last)) branches[last] = fresh();
                branches[last].executed++;
              end
            end
          end
        end
      end
    end
  end

  final begin
    addr_t order[$];
    foreach (branches[last]) if (branches[last].mispredicts > 0) order.push_back(last);
    order.rsort(x) with (branches[x].mispredicts);
    if (unmatched > 0)
      $display(
          "tb_ifu: PROF %s %0d redirects named a block not written by P2", prog_name, unmatched
      );
    foreach (order[n]) begin
      branch_t b;
      addr_t   pc;
      if (n >= top_count) break;
      b  = branches[order[n]];
      pc = pc_of.exists(order[n]) ? pc_of[order[n]] : order[n];
      $display(
          "tb_ifu: MISPREDICT %s pc %h mispredicts %0d executed %0d provider base %0d t1 %0d t2 %0d t3 %0d t4 %0d",
          prog_name, pc, b.mispredicts, b.executed, b.by_provider[0], b.by_provider[1],
          b.by_provider[2], b.by_provider[3], b.by_provider[4]);
    end
  end

endmodule
