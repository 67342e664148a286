// Per-branch profile of back-end mispredictions, printed at the end of a run
module lk_branch_prof
  import lk_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    // High once the back end has matched the warm-up instructions or the rate marker
    input logic                          i_measure,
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

  typedef enum int {
    KIND_NONE,
    KIND_COND,
    KIND_JUMP,
    KIND_CALL,
    KIND_RETURN
  } kind_e;

  // Direction: taken against not taken, an indirect jump or return predicted to fall through
  // included. Target: taken as predicted, to another address.
  typedef struct {
    kind_e  kind;
    longint mispredicts;
    longint direction;
    longint target;
    longint executed;
    longint by_provider[TAGE_TABLES+1];
    longint measured_direction;
    longint measured_target;
    longint measured_executed;
  } branch_t;

  typedef struct {
    addr_t     start;
    dir_pred_t dir;
  } written_t;

  typedef struct {
    addr_t pc;
    kind_e kind;
    addr_t fall;
    addr_t pred_next;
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
  kind_e named_kind;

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

  function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  // Kind of a delivered instruction from its encoding, with the stack hints of jalr
  function automatic kind_e kind_of(logic [31:0] raw, logic rvc);
    logic [4:0] rd;
    logic [4:0] rs1;
    if (rvc) begin
      if (raw[1:0] == 2'b01 && raw[15:14] == 2'b11) return KIND_COND;
      if (raw[1:0] != 2'b10 || raw[15:13] != 3'b100 || raw[6:2] != 5'd0 || raw[11:7] == 5'd0)
        return KIND_NONE;
      rd  = raw[12] ? 5'd1 : 5'd0;
      rs1 = raw[11:7];
    end else begin
      if (raw[6:0] == 7'b1100011) return KIND_COND;
      if (raw[6:0] != 7'b1100111) return KIND_NONE;
      rd  = raw[11:7];
      rs1 = raw[19:15];
    end
    if (is_link(rs1) && (!is_link(rd) || rd != rs1)) return KIND_RETURN;
    if (is_link(rd)) return KIND_CALL;
    return KIND_JUMP;
  endfunction

  function automatic kind_e kind_of_slot(slot_type_e t);
    if (is_cond(t)) return KIND_COND;
    case (t)
      SLOT_IJUMP: return KIND_JUMP;
      SLOT_ICALL: return KIND_CALL;
      SLOT_RET, SLOT_CORET: return KIND_RETURN;
      default: return KIND_NONE;
    endcase
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      KIND_COND: return "cond";
      KIND_JUMP: return "jump";
      KIND_CALL: return "call";
      KIND_RETURN: return "return";
      default: return "none";
    endcase
  endfunction

  function automatic branch_t fresh(kind_e kind);
    branch_t b;
    b.kind = kind;
    b.mispredicts = 0;
    b.direction = 0;
    b.target = 0;
    b.executed = 0;
    b.measured_direction = 0;
    b.measured_target = 0;
    b.measured_executed = 0;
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
            delivered[key] = '{
                pc: pc,
                kind: kind_of(i_uop[lane].raw, i_uop[lane].rvc),
                fall: last + addr_t'(2),
                pred_next: addr_t'(i_uop[lane].pred_next)
            };
          end
        end
      end

      // Branches, indirect jumps and returns the back end found mispredicted
      named = {i_redirect.ftq, i_redirect.slot};
      named_kind = delivered.exists(named) ? delivered[named].kind : KIND_NONE;
      if (i_redirect_valid && i_redirect.kind == RD_BRANCH && named_kind != KIND_NONE) begin
        if (!written.exists(i_redirect.ftq)) begin
          unmatched++;
        end else begin
          written_t w;
          addr_t last;
          int provider;
          bit wrong_direction;
          w = written[i_redirect.ftq];
          last = w.start + addr_t'({i_redirect.slot, 1'b0});
          provider = int'(w.dir.provider[i_redirect.slot]);
          wrong_direction = (delivered[named].pred_next != delivered[named].fall) != i_redirect.taken;
          if (!branches.exists(last)) branches[last] = fresh(named_kind);
          branches[last].mispredicts++;
          if (wrong_direction) begin
            branches[last].direction++;
            if (i_measure) branches[last].measured_direction++;
          end else begin
            branches[last].target++;
            if (i_measure) branches[last].measured_target++;
          end
          if (named_kind == KIND_COND && provider <= TAGE_TABLES)
            branches[last].by_provider[provider]++;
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

      // Executed conditional, indirect and return slots of the blocks taken by the update queue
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
              kind_e kind;
              bit executed;
              addr_t last;
              kind = kind_of_slot(
                  i_retire[k].known[i] ? i_retire[k].types[i] : i_retire[k].pred_types[i]);
              executed = i_retire[k].exit_valid ? (slot_t'(i) <= i_retire[k].exit_slot) :
                  (SLOT_CNT_W'(i) < i_retire[k].nslots);
              if (executed && kind != KIND_NONE) begin
                last = i_retire[k].start + addr_t'(2 * i);
                if (!branches.exists(last)) branches[last] = fresh(kind);
                branches[last].executed++;
                if (i_measure) branches[last].measured_executed++;
              end
            end
          end
        end
      end
    end
  end

  // Indirect jumps and returns after warm-up, by kind, and the dispatch: the indirect jump
  // executed most often after warm-up
  task automatic report_indirect();
    longint missed   [KIND_RETURN+1];
    longint executed [KIND_RETURN+1];
    addr_t  dispatch;
    bit     found;
    foreach (missed[k]) begin
      missed[k]   = 0;
      executed[k] = 0;
    end
    found = 0;
    dispatch = '0;
    foreach (branches[last]) begin
      branch_t b;
      b = branches[last];
      missed[b.kind] += b.measured_direction + b.measured_target;
      executed[b.kind] += b.measured_executed;
      if (b.kind == KIND_JUMP && b.measured_executed > 0 &&
          (!found || b.measured_executed > branches[dispatch].measured_executed)) begin
        dispatch = last;
        found = 1;
      end
    end
    $display(
        "tb_ifu: RATE %s indirect_mispredicts after warm-up: jumps %0d of %0d, calls %0d of %0d, returns %0d of %0d",
        prog_name, missed[KIND_JUMP], executed[KIND_JUMP], missed[KIND_CALL], executed[KIND_CALL],
        missed[KIND_RETURN], executed[KIND_RETURN]);
    if (!found) begin
      $display(
          "tb_ifu: RATE %s dispatch_mispredict_pct not measured: no indirect jump after warm-up",
          prog_name);
    end else begin
      branch_t b;
      b = branches[dispatch];
      $display(
          "tb_ifu: RATE %s dispatch_mispredict_pct %0.2f (%0d mispredicts, %0d executed, pc %h: %0d direction, %0d target)",
          prog_name,
          100.0 * real'(b.measured_direction + b.measured_target) / real'(b.measured_executed),
          b.measured_direction + b.measured_target, b.measured_executed, pc_of.exists(dispatch
          ) ? pc_of[dispatch] : dispatch, b.measured_direction, b.measured_target);
    end
  endtask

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
      string   providers;
      if (n >= top_count) break;
      b = branches[order[n]];
      pc = pc_of.exists(order[n]) ? pc_of[order[n]] : order[n];
      providers = "";
      if (b.kind == KIND_COND)
        providers = $sformatf(
            " provider base %0d t1 %0d t2 %0d t3 %0d t4 %0d",
            b.by_provider[0],
            b.by_provider[1],
            b.by_provider[2],
            b.by_provider[3],
            b.by_provider[4]
        );
      $display(
          "tb_ifu: MISPREDICT %s pc %h %s mispredicts %0d executed %0d direction %0d target %0d%s",
          prog_name, pc, kind_name(b.kind), b.mispredicts, b.executed, b.direction, b.target,
          providers);
    end
    report_indirect();
  end

endmodule
