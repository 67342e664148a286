// AXI4 read slave and refill monitor of the icache testbench

module tb_lk_icache_axi
  import lk_pkg::*;
  import tb_lk_icache_pkg::*;
(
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
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct {
    int serial;
    logic [AXI_ID_W-1:0] id;
    pline_t line;
    logic [AXI_DATA_W-1:0] data[AXI_BEATS];
    logic [1:0] resp[AXI_BEATS];
    int next_beat;
    longint unsigned ready_at;
    bit hold_last;
  } burst_t;

  // Knobs set by the test. A burst reads memory when its AR is taken, so a fill issued before a
  // fence carries the old bytes. hold_last_line keeps the last beat of that line back until
  // fire_req, and fire_plan tells the testbench one edge ahead when it will be presented.
  int ar_ready_pct = 80;
  int r_gap_pct = 20;
  int lat_min = 2;
  int lat_max = 20;
  bit hold_r = 1'b0;
  bit hold_last_valid = 1'b0;
  pline_t hold_last_line;
  bit fire_req = 1'b0;

  // State
  int unsigned rng;
  longint unsigned cycle = 0;
  burst_t bursts[$];
  int serial_next = 0;
  int cur_serial = -1;
  logic arready_r = 1'b0;
  logic rvalid_r = 1'b0;
  axi_r_t r_r = '0;
  logic fire_plan = 1'b0;
  longint unsigned held_presented_at = 0;
  bit held_presented = 1'b0;

  // Monitor state and counts
  bit id_busy[IDS];
  bit line_busy[pline_t];
  int ar_count = 0;
  int ar_count_line[pline_t];
  int outstanding = 0;
  int max_outstanding = 0;
  int beats = 0;
  int lasts = 0;
  int err_bursts = 0;
  int held_hits = 0;
  int held_misses = 0;
  int protocol_errors = 0;
  longint unsigned last_rlast_cycle = 0;
  logic arvalid_prev = 1'b0;
  logic arready_prev = 1'b0;
  axi_ar_t ar_prev = '0;

  initial rng = $urandom | 32'h1;

  function automatic int unsigned next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int find_serial(int serial);
    foreach (bursts[index]) if (bursts[index].serial == serial) return index;
    return -1;
  endfunction

  function automatic int ar_count_of(pline_t line);
    return ar_count_line.exists(line) ? ar_count_line[line] : 0;
  endfunction

  function automatic bit busy(pline_t line);
    return line_busy.exists(line) && line_busy[line];
  endfunction

  // The held last beat is ready to go and nothing else is on the channel
  function automatic bit held_ready();
    foreach (bursts[index]) begin
      if (bursts[index].hold_last && bursts[index].next_beat == AXI_BEATS - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  assign o_arready = arready_r && i_rst_n;
  assign o_rvalid = rvalid_r && i_rst_n;
  assign o_r = r_r;

  // Reset: no port takes a transfer. The cache closes its channels from the second cycle with
  // reset low, its reset register being a cycle behind i_rst_n.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (reset_seen && i_arvalid) begin
        protocol_errors++;
        $error("axi: arvalid high during reset");
      end
      if (reset_seen && i_rready) begin
        protocol_errors++;
        $error("axi: rready high during reset");
      end
      reset_seen = 1'b1;
    end else begin
      reset_seen = 1'b0;
    end
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      bursts.delete();
      line_busy.delete();
      foreach (id_busy[id]) id_busy[id] = 1'b0;
      outstanding = 0;
      cur_serial  = -1;
      arready_r <= 1'b0;
      rvalid_r <= 1'b0;
      r_r <= '0;
      fire_plan <= 1'b0;
      fire_req = 1'b0;
      held_presented = 1'b0;
      arvalid_prev <= 1'b0;
      arready_prev <= 1'b0;
    end else begin
      bit presenting;
      int index;

      // AR held stable until taken
      if (arvalid_prev && !arready_prev && (!i_arvalid || i_ar != ar_prev)) begin
        protocol_errors++;
        $error("axi: AR dropped or changed before arready (was id %0d addr %h)", ar_prev.id,
               ar_prev.addr);
      end
      arvalid_prev <= i_arvalid;
      arready_prev <= o_arready;
      ar_prev <= i_ar;

      // R handshake
      presenting = rvalid_r;
      if (rvalid_r && i_rready) begin
        index = find_serial(cur_serial);
        beats++;
        if (held_presented) begin
          if (cycle == held_presented_at + 1) held_hits++;
          else held_misses++;
          held_presented = 1'b0;
        end
        bursts[index].next_beat++;
        if (bursts[index].next_beat == AXI_BEATS) begin
          lasts++;
          last_rlast_cycle = cycle;
          id_busy[bursts[index].id] = 1'b0;
          line_busy[bursts[index].line] = 1'b0;
          outstanding--;
          bursts.delete(index);
        end
        presenting = 1'b0;
        cur_serial = -1;
      end

      // AR handshake and field checks
      if (i_arvalid && o_arready) begin
        burst_t burst;
        logic [PADDR_W-1:0] base;
        int err_beat;
        base = i_ar.addr;
        if (i_ar.len != 8'd3 || i_ar.size != 3'd4 || i_ar.burst != BURST_INCR) begin
          protocol_errors++;
          $error("axi: AR id %0d addr %h has len %0d size %0d burst %0d", i_ar.id, i_ar.addr,
                 i_ar.len, i_ar.size, i_ar.burst);
        end
        if (i_ar.addr[LINE_OFF_W-1:0] != '0) begin
          protocol_errors++;
          $error("axi: AR addr %h not aligned to the line", i_ar.addr);
        end
        if (id_busy[i_ar.id]) begin
          protocol_errors++;
          $error("axi: AR id %0d reused while outstanding", i_ar.id);
        end
        if (busy(pline_of(base))) begin
          protocol_errors++;
          $error("axi: second outstanding AR for line %h", base);
        end
        burst.serial = serial_next++;
        burst.id = i_ar.id;
        burst.line = pline_of(base);
        burst.next_beat = 0;
        burst.ready_at = cycle + longint'(lat_min) +
            longint'(next_rand()) % longint'(lat_max - lat_min + 1);
        burst.hold_last = hold_last_valid && burst.line == hold_last_line;
        for (int beat = 0; beat < AXI_BEATS; beat++) begin
          for (int half = 0; half < AXI_DATA_W / 16; half++) begin
            burst.data[beat][16*half+:16] =
                mem_half({burst.line, LINE_OFF_W'(16 * beat + 2 * half)}, epoch);
          end
          burst.resp[beat] = RESP_OKAY;
        end
        if (is_bad_line(base)) begin
          err_beat = int'(next_rand() % AXI_BEATS);
          burst.resp[err_beat] = (next_rand() % 2 == 1) ? RESP_SLVERR : RESP_DECERR;
          err_bursts++;
        end
        bursts.push_back(burst);
        id_busy[i_ar.id] = 1'b1;
        line_busy[burst.line] = 1'b1;
        ar_count++;
        ar_count_line[burst.line] = ar_count_of(burst.line) + 1;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // Next beat
      if (!presenting) begin
        rvalid_r <= 1'b0;
        if (fire_plan) begin
          foreach (bursts[candidate]) begin
            if (bursts[candidate].hold_last && bursts[candidate].next_beat == AXI_BEATS - 1) begin
              cur_serial = bursts[candidate].serial;
              bursts[candidate].hold_last = 1'b0;
              r_r <= '{
                  id: bursts[candidate].id,
                  data: bursts[candidate].data[AXI_BEATS-1],
                  resp: bursts[candidate].resp[AXI_BEATS-1],
                  last: 1'b1
              };
              rvalid_r <= 1'b1;
              held_presented = 1'b1;
              held_presented_at = cycle;
              fire_req = 1'b0;
              break;
            end
          end
        end else if (!hold_r && !fire_req && (next_rand() % 100) >= r_gap_pct) begin
          int eligible[$];
          eligible.delete();
          foreach (bursts[candidate]) begin
            if (bursts[candidate].ready_at <= cycle &&
                !(bursts[candidate].hold_last && bursts[candidate].next_beat == AXI_BEATS - 1)) begin
              eligible.push_back(candidate);
            end
          end
          if (eligible.size() > 0) begin
            index = eligible[next_rand()%eligible.size()];
            cur_serial = bursts[index].serial;
            r_r <= '{
                id: bursts[index].id,
                data: bursts[index].data[bursts[index].next_beat],
                resp: bursts[index].resp[bursts[index].next_beat],
                last: bursts[index].next_beat == AXI_BEATS - 1
            };
            rvalid_r <= 1'b1;
          end
        end
      end

      // Present the held beat at the next edge, once the channel is idle
      fire_plan <= fire_req && !fire_plan && !presenting && cur_serial < 0 && held_ready();

      arready_r <= (next_rand() % 100) < ar_ready_pct;
    end
  end

endmodule
