// AXI4 read slave over the program image, standing in for the L2 behind the refill port

module lk_axi_mem_bfm
  import lk_pkg::*;
#(
    parameter int L2_LAT = 20,
    parameter longint unsigned MEM_BASE = 64'h8000_0000,
    parameter int MEM_BYTES = 32'h0040_0000,
    parameter int SEED = 1,
    parameter bit INTERLEAVE = 1'b1,
    parameter int AR_STALL_PCT = 0,
    parameter int R_GAP_PCT = 0,
    parameter string IMAGE = ""
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_arvalid,
    output logic    o_arready,
    input  axi_ar_t i_ar,
    output logic    o_rvalid,
    input  logic    i_rready,
    output axi_r_t  o_r
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int WORDS = MEM_BYTES / 4;
  localparam int LINE_BYTES = 64;
  localparam longint unsigned LINE_MASK = 64'(LINE_BYTES - 1);
  localparam int WORD_W = $clog2(WORDS);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam logic [7:0] AR_LEN = 8'(AXI_BEATS - 1);
  localparam logic [2:0] AR_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int NO_BEAT = -1;

  // Image, and lines that answer with an error
  logic [31:0] mem[WORDS];
  bit persistent_error[longint unsigned];
  bit one_shot_error[longint unsigned];

  // One outstanding burst per ID
  typedef struct {
    bit              valid;
    longint unsigned addr;
    longint unsigned due;
    int              beat;
    int              error_beat;
    bit              decode_error;
  } burst_t;

  burst_t                 bursts               [IDS];
  int                     latency;
  int                     ar_stall_pct;
  int                     r_gap_pct;
  longint unsigned        cycle;
  bit                     reset_seen = 1'b0;
  logic            [31:0] rng_state;
  int                     locked_id;
  int                     current_id;

  // Counters the testbenches read
  int                     served;
  int                     reordered;
  int                     interleaved;
  int                     max_outstanding;

  axi_ar_t                ar_held;
  logic                   ar_waiting;

  // Channel registers, under the beats offered through a mid-run reset
  logic                   arready_q;
  logic                   rvalid_q;
  axi_r_t                 r_q;

  // With +RESET_TRAFFIC, in every reset after the first, arready is offered from R, the first
  // cycle with i_rst_n low, through E, the first with it high again, and an R beat of no burst
  // from R+1 to E. The IFU works as usual in R, so no stray beat is offered there. AXI forbids
  // rvalid from a slave in reset. We break that rule on purpose, to show that the IFU's closed
  // rready keeps these beats out.
  bit                     reset_traffic = 1'b0;
  bit                     booted = 1'b0;
  logic                   rst_n_q = 1'b0;
  logic                   offer_ready;
  logic                   offer_stray;
  axi_r_t                 offer_beat;
  int                     offers = 0;

  assign offer_ready = reset_traffic && booted && (!i_rst_n || !rst_n_q);
  assign offer_stray = reset_traffic && booted && !rst_n_q;
  assign o_arready   = offer_ready || arready_q;
  assign o_rvalid    = offer_stray || rvalid_q;
  assign o_r         = offer_stray ? offer_beat : r_q;

  function automatic axi_r_t stray_beat(int count);
    axi_r_t beat;
    beat = '0;
    beat.id = AXI_ID_W'(count);
    beat.data = {(AXI_DATA_W / 32) {32'h0bad_f00d ^ 32'(count)}};
    beat.last = count % AXI_BEATS == AXI_BEATS - 1;
    return beat;
  endfunction

  always @(posedge i_clk) begin
    if (offer_stray) offers++;
    offer_beat <= stray_beat(offers);
    booted     <= booted || (i_rst_n && rst_n_q);
    rst_n_q    <= i_rst_n;
  end

  function automatic logic [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return percent > 0 && int'(next_random() % 100) < percent;
  endfunction

  function automatic bit in_memory(longint unsigned addr);
    return addr >= MEM_BASE && addr - MEM_BASE < longint'(MEM_BYTES);
  endfunction

  function automatic logic [31:0] read_word(longint unsigned addr);
    if (!in_memory(addr)) return '0;
    return mem[int'((addr-MEM_BASE)>>2)];
  endfunction

  task automatic load(string path);
    foreach (mem[i]) mem[i] = '0;
    $readmemh(path, mem);
  endtask

  task automatic write_byte(longint unsigned addr, logic [7:0] data);
    logic [WORD_W-1:0] word;
    if (!in_memory(addr)) begin
      $error("lk_axi_mem_bfm: write outside memory at %h", addr);
      return;
    end
    word = WORD_W'((addr - MEM_BASE) >> 2);
    mem[word][8*addr[1:0]+:8] = data;
  endtask

  // "P <address> <bytes>" from the golden trace
  task automatic apply_patch(string line);
    longint unsigned addr;
    string bytes;
    logic [7:0] value;
    if ($sscanf(line, "P %h %s", addr, bytes) != 2 || bytes.len() % 2 != 0) begin
      $error("lk_axi_mem_bfm: malformed patch line '%s'", line);
      return;
    end
    for (int i = 0; i < bytes.len() / 2; i++) begin
      if ($sscanf(bytes.substr(2 * i, 2 * i + 1), "%h", value) != 1) begin
        $error("lk_axi_mem_bfm: malformed patch bytes '%s'", bytes);
        return;
      end
      write_byte(addr + longint'(i), value);
    end
  endtask

  function automatic longint unsigned line_of(longint unsigned addr);
    return addr & ~LINE_MASK;
  endfunction

  // Error on the next refill of this line only
  task automatic inject_error(longint unsigned addr);
    one_shot_error[line_of(addr)] = 1'b1;
  endtask

  // Error on every refill of this line
  task automatic add_error_line(longint unsigned addr);
    persistent_error[line_of(addr)] = 1'b1;
  endtask

  task automatic clear_bursts();
    foreach (bursts[i]) bursts[i].valid = 1'b0;
    locked_id = NO_BEAT;
  endtask

  initial begin
    string path;
    string list;
    int start;
    longint unsigned addr;

    latency = L2_LAT;
    ar_stall_pct = AR_STALL_PCT;
    r_gap_pct = R_GAP_PCT;
    rng_state = SEED == 0 ? 32'h1 : 32'(SEED);
    void'($value$plusargs("L2_LAT=%d", latency));
    void'($value$plusargs("AXI_AR_STALL=%d", ar_stall_pct));
    void'($value$plusargs("AXI_R_GAP=%d", r_gap_pct));
    reset_traffic = $test$plusargs("RESET_TRAFFIC");
    if ($value$plusargs("AXI_SEED=%d", start) && start != 0) rng_state = 32'(start);
    if (latency < 1) $fatal(1, "lk_axi_mem_bfm: L2_LAT must be at least 1");

    path = IMAGE;
    void'($value$plusargs("IMAGE=%s", path));
    if (path != "") load(path);

    // +AXI_ERR=80001000,80002040 lists lines that always answer SLVERR
    if ($value$plusargs("AXI_ERR=%s", list)) begin
      start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          if ($sscanf(list.substr(start, i - 1), "%h", addr) != 1)
            $fatal(1, "lk_axi_mem_bfm: bad +AXI_ERR entry in '%s'", list);
          add_error_line(addr);
          start = i + 1;
        end
      end
    end

    served = 0;
    reordered = 0;
    interleaved = 0;
    max_outstanding = 0;
    cycle = 0;
    clear_bursts();

    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        // The IFU closes its channels from the second reset cycle, a register after i_rst_n
        if (reset_seen && i_arvalid) $error("lk_axi_mem_bfm: arvalid during reset");
        if (reset_seen && i_rready) $error("lk_axi_mem_bfm: rready during reset");
        reset_seen = 1;
        clear_bursts();
        ar_waiting <= 1'b0;
        arready_q <= 1'b0;
        rvalid_q <= 1'b0;
        r_q <= '0;
        current_id = NO_BEAT;
      end else begin
        reset_seen = 0;
        cycle++;

        // AR stays put until taken
        if (ar_waiting && (!i_arvalid || i_ar != ar_held))
          $error("lk_axi_mem_bfm: AR changed or dropped before arready");
        if (i_arvalid && arready_q) begin
          accept(i_ar);
        end
        ar_waiting <= i_arvalid && !arready_q;
        ar_held <= i_ar;

        // R beat taken
        if (rvalid_q && i_rready) begin
          if (bursts[current_id].beat == AXI_BEATS - 1) begin
            bursts[current_id].valid = 1'b0;
            locked_id = NO_BEAT;
            served++;
          end else begin
            bursts[current_id].beat++;
            locked_id = current_id;
          end
        end

        // next beat, held until rready
        if (!rvalid_q || i_rready) begin
          int id;
          id = chance(r_gap_pct) ? NO_BEAT : pick_burst();
          if (id != NO_BEAT) begin
            if (current_id != NO_BEAT && id != current_id && bursts[current_id].valid && bursts[current_id].beat != 0)
              interleaved++;
            current_id = id;
            r_q <= beat_of(AXI_ID_W'(id));
            rvalid_q <= 1'b1;
          end else begin
            rvalid_q <= 1'b0;
          end
        end

        arready_q <= !chance(ar_stall_pct);
      end
    end
  end

  function automatic axi_r_t beat_of(logic [AXI_ID_W-1:0] id);
    axi_r_t beat;
    longint unsigned addr;
    beat = '0;
    beat.id = id;
    beat.last = bursts[id].beat == AXI_BEATS - 1;
    addr = bursts[id].addr + longint'(BEAT_BYTES * bursts[id].beat);
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      beat.data[32*w+:32] = read_word(addr + longint'(4 * w));
    end
    if (bursts[id].decode_error) beat.resp = RESP_DECERR;
    else if (bursts[id].beat == bursts[id].error_beat) beat.resp = RESP_SLVERR;
    else beat.resp = RESP_OKAY;
    return beat;
  endfunction

  task automatic accept(axi_ar_t ar);
    int id;
    int outstanding;
    longint unsigned line;
    id   = int'(ar.id);
    line = line_of(longint'(ar.addr));
    if (ar.len != AR_LEN || ar.size != AR_SIZE || ar.burst != BURST_INCR)
      $error(
          "lk_axi_mem_bfm: AR len %0d size %0d burst %0d, expected a line burst",
          ar.len,
          ar.size,
          ar.burst
      );
    if (longint'(ar.addr) != line)
      $error("lk_axi_mem_bfm: AR address %h not line aligned", ar.addr);
    if (bursts[id].valid) $error("lk_axi_mem_bfm: AR ID %0d already outstanding", id);
    foreach (bursts[i]) begin
      if (bursts[i].valid && bursts[i].addr == line)
        $error("lk_axi_mem_bfm: line %h requested by IDs %0d and %0d", line, i, id);
    end

    bursts[id].valid = 1'b1;
    bursts[id].addr = line;
    bursts[id].due = cycle + longint'(latency) - 1;
    bursts[id].beat = 0;
    bursts[id].decode_error = !in_memory(line);
    bursts[id].error_beat = NO_BEAT;
    if (persistent_error.exists(line) || one_shot_error.exists(line)) begin
      bursts[id].error_beat = int'(next_random() % AXI_BEATS);
      one_shot_error.delete(line);
    end

    outstanding = 0;
    foreach (bursts[i]) outstanding += int'(bursts[i].valid);
    if (outstanding > max_outstanding) max_outstanding = outstanding;
  endtask

  // Pick the next beat among bursts whose latency has passed. A burst taken at this edge
  // with L2_LAT 1 is already due, so its first beat is valid in the next cycle.
  function automatic bit burst_ready(logic [AXI_ID_W-1:0] id);
    return bursts[id].valid && bursts[id].due <= cycle;
  endfunction

  function automatic int pick_burst();
    int count;
    int skip;
    int choice;
    longint unsigned oldest_due;
    if (!INTERLEAVE && locked_id != NO_BEAT) return locked_id;
    count = 0;
    oldest_due = '1;
    foreach (bursts[i]) begin
      if (burst_ready(AXI_ID_W'(i))) begin
        count++;
        if (bursts[i].due < oldest_due) oldest_due = bursts[i].due;
      end
    end
    if (count == 0) return NO_BEAT;

    skip   = int'(next_random() % 32'(count));
    choice = NO_BEAT;
    foreach (bursts[i]) begin
      if (burst_ready(AXI_ID_W'(i))) begin
        if (skip == 0 && choice == NO_BEAT) choice = i;
        skip--;
      end
    end
    if (bursts[choice].beat == 0 && bursts[choice].due > oldest_due) reordered++;
    return choice;
  endfunction

endmodule
