// Golden trace, instruction classes and the committed-path model of the top-level testbench
package lk_tb_pkg;
  import lk_pkg::*;

  localparam logic [31:0] ENC_ECALL = 32'h0000_0073;
  localparam logic [31:0] ENC_EBREAK = 32'h0010_0073;
  localparam logic [15:0] ENC_C_EBREAK = 16'h9002;
  localparam logic [31:0] ENC_MRET = 32'h3020_0073;
  localparam logic [31:0] ENC_SRET = 32'h1020_0073;
  localparam logic [31:0] ENC_NOP = 32'h0000_0013;
  localparam logic [15:0] ENC_C_NOP = 16'h0001;
  localparam int HIST_BITS = 256;
  localparam int FOLD_IDX_W = TAGE_IDX_W;
  localparam int FOLD_TAG_W = TAGE_TAG_W;
  localparam int FOLD_TAG2_W = TAGE_TAG_W - 1;

  // What the back end does with one accepted instruction
  typedef enum int {
    ACT_NONE,
    ACT_BRANCH,
    ACT_TRAP,
    ACT_XRET,
    ACT_FENCE_I,
    ACT_SFENCE,
    ACT_CSR
  } action_e;

  // One instruction of the expected stream
  typedef struct {
    int          index;
    bit          handler;
    logic [63:0] pc;
    logic [31:0] enc;
    bit          rvc;
    priv_e       priv;
    logic [63:0] next_pc;
    priv_e       next_priv;
    bit          last;
  } expect_t;

  // Control-transfer view of one encoding
  typedef struct {
    bit          cond;
    bit          jal;
    bit          jalr;
    logic [4:0]  rd;
    logic [4:0]  rs1;
    logic [63:0] offset;
  } ctrl_t;

  function automatic int inst_len(logic [31:0] enc);
    return enc[1:0] == 2'b11 ? 4 : 2;
  endfunction

  function automatic ctrl_t decode_ctrl(logic [31:0] enc);
    ctrl_t c;
    c = '{default: '0};
    if (enc[1:0] == 2'b11) begin
      c.rd  = enc[11:7];
      c.rs1 = enc[19:15];
      case (enc[6:0])
        7'b1100011: begin
          c.cond   = 1'b1;
          c.offset = {{52{enc[31]}}, enc[7], enc[30:25], enc[11:8], 1'b0};
        end
        7'b1101111: begin
          c.jal = 1'b1;
          c.offset = {{44{enc[31]}}, enc[19:12], enc[20], enc[30:21], 1'b0};
        end
        7'b1100111: c.jalr = enc[14:12] == 3'b000;
        default: ;
      endcase
    end else if (enc[1:0] == 2'b01) begin
      case (enc[15:13])
        3'b101: begin
          c.jal = 1'b1;
          c.offset = {
            {53{enc[12]}}, enc[8], enc[10:9], enc[6], enc[7], enc[2], enc[11], enc[5:3], 1'b0
          };
        end
        3'b110, 3'b111: begin
          c.cond   = 1'b1;
          c.offset = {{56{enc[12]}}, enc[6:5], enc[2], enc[11:10], enc[4:3], 1'b0};
        end
        default: ;
      endcase
    end else if (enc[1:0] == 2'b10 && enc[15:13] == 3'b100 && enc[6:2] == 5'd0 &&
                 enc[11:7] != 5'd0) begin
      c.jalr = 1'b1;
      c.rs1  = enc[11:7];
      c.rd   = enc[12] ? 5'd1 : 5'd0;
    end
    return c;
  endfunction

  function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic ras_op_e ras_action(ctrl_t c);
    if (c.jal) return is_link(c.rd) ? RAS_PUSH : RAS_NONE;
    if (!c.jalr) return RAS_NONE;
    if (is_link(c.rd) && (!is_link(c.rs1) || c.rs1 == c.rd)) return RAS_PUSH;
    if (!is_link(c.rd) && is_link(c.rs1)) return RAS_POP;
    if (is_link(c.rd) && is_link(c.rs1)) return RAS_POP_PUSH;
    return RAS_NONE;
  endfunction

  function automatic bit is_xret(logic [31:0] enc);
    return enc == ENC_MRET || enc == ENC_SRET;
  endfunction

  function automatic bit is_env_trap(logic [31:0] enc);
    return enc == ENC_ECALL || enc == ENC_EBREAK || (enc[1:0] != 2'b11 && enc[15:0] == ENC_C_EBREAK);
  endfunction

  function automatic bit is_fence_i(logic [31:0] enc);
    return enc[6:0] == 7'b0001111 && enc[14:12] == 3'b001;
  endfunction

  function automatic bit is_sfence(logic [31:0] enc);
    return enc[6:0] == 7'b1110011 && enc[31:25] == 7'b0001001 && enc[14:7] == 8'd0;
  endfunction

  function automatic bit is_ctrl(logic [31:0] enc);
    ctrl_t c;
    c = decode_ctrl(enc);
    return c.cond || c.jal || c.jalr;
  endfunction

  // A delivered direct branch or jump predicted taken to a next PC other than its own target,
  // which decode must redirect
  function automatic bit target_wrong(uop_t u, output pc_t target);
    logic [31:0] enc;
    ctrl_t c;
    pc_t fall;
    enc = u.raw[1:0] == 2'b11 ? u.raw : {16'b0, u.raw[15:0]};
    c = decode_ctrl(enc);
    target = pc_t'(u.pc + c.offset);
    fall = pc_t'(u.pc + 64'(inst_len(enc)));
    if (u.exc.valid || !(c.jal || c.cond)) return 0;
    return pc_t'(u.pred_next) != fall && pc_t'(u.pred_next) != target;
  endfunction

  // First valid lane of a bundle, -1 when it is empty
  function automatic int first_lane(logic [DEC_WIDTH-1:0] valid);
    for (int lane = 0; lane < DEC_WIDTH; lane++) if (valid[lane]) return lane;
    return -1;
  endfunction

  // A bundle at the output that is not the one left waiting there in the cycle before
  function automatic bit bundle_fresh(logic [DEC_WIDTH-1:0] valid, uop_t [DEC_WIDTH-1:0] uop,
                                      bit held, uop_t held_first);
    int first;
    first = first_lane(valid);
    if (first < 0) return 0;
    return !(held && uop[first].pc == held_first.pc && uop[first].ftq == held_first.ftq &&
             uop[first].slot == held_first.slot);
  endfunction

  // Lowest lane of a bundle with a wrong direct target, -1 when there is none
  function automatic int wrong_lane(logic [DEC_WIDTH-1:0] valid, uop_t [DEC_WIDTH-1:0] uop,
                                    output pc_t target);
    target = '0;
    for (int lane = 0; lane < DEC_WIDTH; lane++)
      if (valid[lane] && target_wrong(uop[lane], target)) return lane;
    return -1;
  endfunction

  function automatic string priv_name(priv_e p);
    case (p)
      PRIV_M:  return "M";
      PRIV_S:  return "S";
      PRIV_U:  return "U";
      default: return "?";
    endcase
  endfunction

  // Golden trace: I, C, P and E lines, held whole
  class lk_golden_trace;
    logic [63:0] pc[$];
    logic [31:0] enc[$];
    priv_e priv[$];
    int line_of[$];
    csr_write_t csr_of[int][$];
    string patch_of[int][$];
    bit ended;
    string path;

    function new();
      ended = 0;
    endfunction

    function automatic bit load(string file_path, output string error);
      int fd;
      int line_no;
      string text;
      string pending_patch[$];
      path = file_path;
      fd   = $fopen(file_path, "r");
      if (fd == 0) begin
        error = $sformatf("cannot open trace %s", file_path);
        return 0;
      end
      line_no = 0;
      while (!$feof(
          fd
      )) begin
        string kind;
        logic [63:0] value;
        logic [63:0] data;
        string word;
        string priv_text;
        int count;
        text = "";
        if ($fgets(text, fd) == 0) break;
        line_no++;
        while (text.len() > 0 && (text[text.len()-1] inside {8'h0a, 8'h0d}))
        text = text.substr(0, text.len() - 2);
        if (text.len() == 0 || text[0] == "#") continue;
        if (ended) begin
          error = $sformatf("%s:%0d: line after E", file_path, line_no);
          return 0;
        end
        case (text[0])
          "I": begin
            count = $sscanf(text, "I %h %s %s", value, word, priv_text);
            if (count != 3 || !(word.len() inside {4, 8}) || priv_text.len() != 1) begin
              error = $sformatf("%s:%0d: cannot parse '%s'", file_path, line_no, text);
              return 0;
            end
            void'($sscanf(word, "%h", data));
            pc.push_back(value);
            enc.push_back(word.len() == 4 ? {16'h0, data[15:0]} : data[31:0]);
            case (priv_text)
              "M": priv.push_back(PRIV_M);
              "S": priv.push_back(PRIV_S);
              "U": priv.push_back(PRIV_U);
              default: begin
                error = $sformatf("%s:%0d: bad privilege in '%s'", file_path, line_no, text);
                return 0;
              end
            endcase
            if (word.len() == 4 && data[1:0] == 2'b11 || word.len() == 8 && data[1:0] != 2'b11) begin
              error = $sformatf("%s:%0d: encoding length does not match '%s'", file_path, line_no,
                                text);
              return 0;
            end
            line_of.push_back(line_no);
            foreach (pending_patch[i]) patch_of[pc.size()-1].push_back(pending_patch[i]);
            pending_patch.delete();
          end
          "C": begin
            csr_write_t w;
            if ($sscanf(text, "C %h %h", value, data) != 2 || pc.size() == 0) begin
              error = $sformatf("%s:%0d: cannot parse '%s'", file_path, line_no, text);
              return 0;
            end
            w.addr = value[11:0];
            w.data = data;
            csr_of[pc.size()-1].push_back(w);
          end
          "P": pending_patch.push_back(text);
          "E": ended = 1;
          default: begin
            error = $sformatf("%s:%0d: unknown line '%s'", file_path, line_no, text);
            return 0;
          end
        endcase
      end
      $fclose(fd);
      if (!ended) begin
        error = $sformatf("%s: no E line", file_path);
        return 0;
      end
      if (pc.size() == 0) begin
        error = $sformatf("%s: no instructions", file_path);
        return 0;
      end
      if (pending_patch.size() != 0) begin
        error = $sformatf("%s: P line with no instruction after it", file_path);
        return 0;
      end
      return 1;
    endfunction

    function automatic int size();
      return pc.size();
    endfunction

    function automatic expect_t get(int index);
      expect_t e;
      e.index = index;
      e.handler = 0;
      e.pc = pc[index];
      e.enc = enc[index];
      e.rvc = enc[index][1:0] != 2'b11;
      e.priv = priv[index];
      e.last = index == pc.size() - 1;
      e.next_pc = e.last ? '0 : pc[index+1];
      e.next_priv = e.last ? priv[index] : priv[index+1];
      return e;
    endfunction
  endclass

  localparam int VIEW_BITS = TAGE_HIST_LEN[TAGE_TABLES-1];

  // Whole history and return stack, by stack position as the circular array holds them
  typedef struct {
    bit [HIST_BITS-1:0]   ghist;
    bit [GHIST_PTR_W-1:0] ptr;
    bit [PHIST_W-1:0]     phist;
    bit [IPATH_W-1:0]     ipath;
    bit [PC_W-1:0]        ras[RAS_DEPTH];
    bit [RAS_PTR_W-1:0]   top;
  } commit_state_t;

  // History and return stack recomputed from the committed stream
  class lk_commit_model;
    bit [HIST_BITS-1:0] ghist;
    // History bits shifted in since reset, modulo the history buffer
    bit [GHIST_PTR_W-1:0] ptr;
    bit [PHIST_W-1:0] phist;
    // Indirect path history: shifted by one with the eight-bit hash of every taken target
    bit [IPATH_W-1:0] ipath;
    bit [PC_W-1:0] ras[RAS_DEPTH];
    int unsigned top;

    function new();
      clear();
    endfunction

    function automatic void clear();
      ghist = '0;
      ptr   = '0;
      phist = '0;
      ipath = '0;
      top   = 0;
      foreach (ras[i]) ras[i] = '0;
    endfunction

    function automatic void copy(lk_commit_model other);
      ghist = other.ghist;
      ptr   = other.ptr;
      phist = other.phist;
      ipath = other.ipath;
      ras   = other.ras;
      top   = other.top;
    endfunction

    function automatic void shift(bit value);
      ghist = {ghist[HIST_BITS-2:0], value};
      ptr++;
    endfunction

    // One executed instruction and the address of the one after it
    function automatic void commit(logic [63:0] pc, logic [31:0] enc, logic [63:0] next_pc);
      ctrl_t c;
      bit taken;
      ras_op_e op;
      logic [63:0] fall;
      c = decode_ctrl(enc);
      if (!(c.cond || c.jal || c.jalr)) return;
      fall  = pc + 64'(inst_len(enc));
      taken = c.cond ? next_pc != fall : 1'b1;
      shift(taken);
      if (taken) begin
        phist = {phist[PHIST_W-3:0], next_pc[2:1]};
        ipath = {ipath[18:0], 1'b0} ^ {12'b0, next_pc[8:1] ^ next_pc[16:9]};
      end
      op = ras_action(c);
      case (op)
        RAS_PUSH: begin
          top = (top + 1) % RAS_DEPTH;
          ras[top] = fall[PC_W-1:0];
        end
        RAS_POP: top = (top + RAS_DEPTH - 1) % RAS_DEPTH;
        RAS_POP_PUSH: ras[top] = fall[PC_W-1:0];
        default: ;
      endcase
    endfunction

    function automatic logic [15:0] fold(int length, int width);
      logic [15:0] value;
      value = '0;
      for (int i = 0; i < length; i++) value[i%width] ^= ghist[i];
      return value;
    endfunction

    function automatic bit [PC_W-1:0] ras_entry(int depth);
      return ras[(top+RAS_DEPTH-depth)%RAS_DEPTH];
    endfunction

    function automatic commit_state_t state();
      commit_state_t s;
      s.ghist = ghist;
      s.ptr   = ptr;
      s.phist = phist;
      s.ipath = ipath;
      s.ras   = ras;
      s.top   = RAS_PTR_W'(top);
      return s;
    endfunction
  endclass

  // Differences of a recovered state from the committed one, empty when they agree. Only the
  // history bits the tables reach are compared.
  function automatic string state_diff(commit_state_t seen, commit_state_t want);
    string what;
    what = "";
    if (seen.ghist[VIEW_BITS-1:0] != want.ghist[VIEW_BITS-1:0])
      what = {
        what,
        $sformatf(" history %h expected %h;", seen.ghist[VIEW_BITS-1:0], want.ghist[VIEW_BITS-1:0])
      };
    if (seen.ptr != want.ptr)
      what = {what, $sformatf(" history pointer %0d expected %0d;", seen.ptr, want.ptr)};
    if (seen.phist != want.phist)
      what = {what, $sformatf(" phist %h expected %h;", seen.phist, want.phist)};
    if (seen.ipath != want.ipath)
      what = {what, $sformatf(" ipath %h expected %h;", seen.ipath, want.ipath)};
    if (seen.top != want.top)
      what = {what, $sformatf(" stack pointer %0d expected %0d;", seen.top, want.top)};
    for (int p = 0; p < RAS_DEPTH; p++) begin
      if (seen.ras[p] != want.ras[p])
        what = {what, $sformatf(" stack[%0d] %h expected %h;", p, seen.ras[p], want.ras[p])};
    end
    return what;
  endfunction

  // Recovered states of align and decode restarts, held until the restart block's first
  // instruction retires, when the committed model reaches the named instruction
  class lk_recover_check;
    typedef struct {
      ftq_idx_t      ftq;
      pc_t           start;
      longint        rd_cycle;
      rd_src_e       src;
      commit_state_t seen;
      string         unknown;
    } pending_t;

    // The views as sampled in the current cycle. The state is two-state, so the views with an
    // unknown bit are named apart, or they would read as zero and match a cleared stack.
    commit_state_t seen;
    string unknown;
    pending_t pending[int];
    longint reset_checks;
    longint be_checks;
    longint internal_checks;
    longint internal_dropped;

    function new();
      unknown = "";
      reset_checks = 0;
      be_checks = 0;
      internal_checks = 0;
      internal_dropped = 0;
    endfunction

    function automatic void clear();
      pending.delete();
    endfunction

    // Any FTQ write to an entry ends the wait of a restart block held there
    function automatic void written(int entry);
      if (pending.exists(entry)) begin
        internal_dropped++;
        pending.delete(entry);
      end
    endfunction

    function automatic void hold(ftq_idx_t ftq, pc_t start, longint rd_cycle, rd_src_e src,
                                 commit_state_t seen);
      pending_t p;
      written(int'(ftq.entry));
      p.ftq = ftq;
      p.start = start;
      p.rd_cycle = rd_cycle;
      p.src = src;
      p.seen = seen;
      p.unknown = unknown;
      pending[int'(ftq.entry)] = p;
    endfunction

    // Called for every retired instruction before the model takes it
    function automatic string retire(ftq_idx_t ftq, logic [63:0] pc, lk_commit_model model);
      pending_t p;
      string what;
      if (!pending.exists(int'(ftq.entry))) return "";
      p = pending[int'(ftq.entry)];
      if (ftq != p.ftq) return "";
      pending.delete(int'(ftq.entry));
      if (pc[PC_W-1:0] != p.start) begin
        internal_dropped++;
        return "";
      end
      internal_checks++;
      what = {p.unknown, state_diff(p.seen, model.state())};
      if (what == "") return "";
      return $sformatf(
          "state recovered after the %s redirect of cycle %0d (restart %h, FTQ %0d.%0d):%s",
          p.src == SRC_ALIGN ? "align" : "decode",
          p.rd_cycle,
          p.start,
          p.ftq.entry,
          p.ftq.pos,
          what
      );
    endfunction
  endclass

  // Translations the L2 TLB port has answered, for the testbench to find the physical line of
  // a delivered virtual PC. Leaves are kept per ASID (global ones apart) until an sfence.vma.
  // The ITLB drops the responses of requests that an sfence.vma met, so they are left out.
  class lk_tlb_shadow;
    typedef struct {
      logic [1:0]       level;
      logic [PPN_W-1:0] ppn;
    } leaf_t;

    logic [VPN_W-1:0] req_vpn[1<<L2TLB_ID_W];
    logic [ASID_W-1:0] req_asid[1<<L2TLB_ID_W];
    bit req_dropped[1<<L2TLB_ID_W];
    leaf_t leaves[logic [ASID_W+VPN_W+1:0]];
    leaf_t global_leaves[logic [VPN_W+1:0]];
    logic [ASID_W-1:0] asid;

    function new();
      clear();
      asid = '0;
    endfunction

    function automatic void clear();
      leaves.delete();
      global_leaves.delete();
      foreach (req_dropped[id]) req_dropped[id] = 1;
    endfunction

    function automatic logic [VPN_W-1:0] part(logic [VPN_W-1:0] vpn, int level);
      return vpn >> (9 * level);
    endfunction

    function automatic void request(l2tlb_req_t req, bit dropped);
      req_vpn[req.id] = req.vpn;
      req_asid[req.id] = req.asid;
      req_dropped[req.id] = dropped;
    endfunction

    function automatic void response(l2tlb_resp_t resp);
      leaf_t leaf;
      logic [VPN_W-1:0] vpn;
      if (resp.fault || resp.level > 2'd2 || req_dropped[resp.id]) return;
      leaf.level = resp.level;
      leaf.ppn = resp.ppn;
      vpn = part(req_vpn[resp.id], int'(resp.level));
      if (resp.g) global_leaves[{resp.level, vpn}] = leaf;
      else leaves[{req_asid[resp.id], resp.level, vpn}] = leaf;
    endfunction

    function automatic void satp(logic [XLEN-1:0] value);
      asid = value[59:44];
    endfunction

    // Physical address of a virtual one under the current ASID, when a leaf covers it
    function automatic bit translate(logic [XLEN-1:0] va, output logic [PADDR_W-1:0] pa);
      logic [VPN_W-1:0] vpn;
      vpn = va[VADDR_W-1:PAGE_OFF_W];
      pa  = '0;
      for (int level = 0; level < 3; level++) begin
        leaf_t leaf;
        logic [PPN_W-1:0] mask;
        bit found;
        found = 0;
        if (leaves.exists({asid, 2'(level), part(vpn, level)})) begin
          leaf  = leaves[{asid, 2'(level), part(vpn, level)}];
          found = 1;
        end else if (global_leaves.exists({2'(level), part(vpn, level)})) begin
          leaf  = global_leaves[{2'(level), part(vpn, level)}];
          found = 1;
        end
        if (found) begin
          mask = (PPN_W'(1) << (9 * level)) - 1'b1;
          pa   = {(leaf.ppn & ~mask) | (PPN_W'(vpn) & mask), va[PAGE_OFF_W-1:0]};
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

endpackage

// Top-level ports of lk_ifu as the monitors watch them, driven by tb_ifu
interface lk_ifu_ports
  import lk_pkg::*;
();
  logic                         clk;
  logic                         rst_n;
  uop_t         [DEC_WIDTH-1:0] uop;
  logic         [DEC_WIDTH-1:0] uop_valid;
  logic                         uop_ready;
  logic                         redirect_valid;
  be_redirect_t                 redirect;
  logic                         csr_valid;
  csr_write_t                   csr;
  logic                         arvalid;
  logic                         arready;
  axi_ar_t                      ar;
  logic                         rvalid;
  logic                         rready;
  axi_r_t                       r;
  logic                         tlb_req_valid;
  logic                         tlb_req_ready;
  l2tlb_req_t                   tlb_req;
  logic                         tlb_resp_valid;
  l2tlb_resp_t                  tlb_resp;
  events_t                      events;

  modport monitor(
      input clk,
      input rst_n,
      input uop,
      input uop_valid,
      input uop_ready,
      input redirect_valid,
      input redirect,
      input csr_valid,
      input csr,
      input arvalid,
      input arready,
      input ar,
      input rvalid,
      input rready,
      input r,
      input tlb_req_valid,
      input tlb_req_ready,
      input tlb_req,
      input tlb_resp_valid,
      input tlb_resp,
      input events
  );
endinterface
