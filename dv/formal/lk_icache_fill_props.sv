// Fill buffer properties, checked against a shadow of each buffer built from the ports
module lk_icache_fill_props
  import lk_pkg::*;
  import lk_icache_pkg::*;
#(
    parameter int FWD_BOUND = 24
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic                                          i_fence,
    input fill_req_t  [IC_FILL_REQS-1:0]                 i_req,
    input fill_resp_t [IC_FILL_REQS-1:0]                 o_resp,
    input logic       [IC_FILL_REQS-1:0]                 o_alloc,
    input logic                                          o_tag_read,
    input fill_done_t                                    o_fwd,
    input fill_done_t                                    o_done,
    input logic                                          o_axi_arvalid,
    input logic                                          i_axi_arready,
    input axi_ar_t                                       o_axi_ar,
    input logic                                          i_axi_rvalid,
    input logic                                          o_axi_rready,
    input axi_r_t                                        i_axi_r,
    input logic       [IC_FILL_BUFS-1:0]                 live,
    input logic       [IC_FILL_BUFS-1:0][IC_PLINE_W-1:0] pline_r,
    input logic       [IC_FILL_BUFS-1:0][           2:0] state_r,
    input logic       [IC_FILL_BUFS-1:0][           1:0] beat_r,
    input logic       [IC_FILL_BUFS-1:0]                 dropped_r,
    input logic                                          ar_lock_r,
    input logic       [    AXI_ID_W-1:0]                 ar_lock_id_r,
    input logic                                          i0_valid_r,
    input logic       [    AXI_ID_W-1:0]                 i0_id_r
);

  localparam int BUFS = IC_FILL_BUFS;
  localparam int BEAT_W = $clog2(AXI_BEATS);
  localparam int WAIT_W = $clog2(FWD_BOUND + 2);
  localparam logic [2:0] AR_SIZE = 3'($clog2(AXI_DATA_W / 8));

  // Buffer states in the unit's encoding
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_ADDR = 3'd1;
  localparam logic [2:0] ST_DATA = 3'd2;
  localparam logic [2:0] ST_FULL = 3'd3;
  localparam logic [2:0] ST_INST = 3'd4;

  // Shadow of each buffer
  logic    [BUFS-1:0]                 held_r;
  logic    [BUFS-1:0][IC_PLINE_W-1:0] line_r;
  logic    [BUFS-1:0]                 ar_sent_r;
  logic    [BUFS-1:0]                 ar_out_r;
  logic    [BUFS-1:0][    BEAT_W-1:0] beats_r;
  logic    [BUFS-1:0]                 got_last_r;
  logic    [BUFS-1:0]                 fenced_r;
  logic    [BUFS-1:0][    WAIT_W-1:0] wait_r;
  logic                               ar_wait_r;
  axi_ar_t                            ar_last_r;

  logic    [BUFS-1:0]                 alloc;
  logic    [BUFS-1:0][IC_PLINE_W-1:0] alloc_line;
  logic                               ar_fire;
  logic                               r_fire;
  logic    [BUFS-1:0]                 last_beat;
  logic    [BUFS-1:0]                 handed;

  // Allocation seen at the ports
  always_comb begin
    alloc      = '0;
    alloc_line = '0;
    for (int r = 0; r < IC_FILL_REQS; r++) begin
      if (o_alloc[r]) begin
        alloc[o_resp[r].id]      = 1'b1;
        alloc_line[o_resp[r].id] = i_req[r].pline;
      end
    end
  end

  assign ar_fire = o_axi_arvalid && i_axi_arready;
  assign r_fire  = i_axi_rvalid && o_axi_rready;

  for (genvar b = 0; b < BUFS; b++) begin : g_ports
    assign last_beat[b] = r_fire && i_axi_r.last && (i_axi_r.id == AXI_ID_W'(b));
    assign handed[b]    = o_fwd.valid && (o_fwd.id == AXI_ID_W'(b));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= '0;
      ar_sent_r  <= '0;
      ar_out_r   <= '0;
      beats_r    <= '0;
      got_last_r <= '0;
      fenced_r   <= '0;
      wait_r     <= '0;
      ar_wait_r  <= 1'b0;
    end else begin
      for (int b = 0; b < BUFS; b++) begin
        if (alloc[b]) begin
          held_r[b]     <= 1'b1;
          line_r[b]     <= alloc_line[b];
          ar_sent_r[b]  <= 1'b0;
          got_last_r[b] <= 1'b0;
          fenced_r[b]   <= 1'b0;
        end else begin
          if (handed[b]) held_r[b] <= 1'b0;
          if (i_fence && held_r[b]) fenced_r[b] <= 1'b1;
        end

        if (ar_fire && (o_axi_ar.id == AXI_ID_W'(b))) begin
          ar_sent_r[b] <= 1'b1;
          ar_out_r[b]  <= 1'b1;
          beats_r[b]   <= '0;
        end else if (r_fire && (i_axi_r.id == AXI_ID_W'(b))) begin
          beats_r[b] <= beats_r[b] + 1'b1;
          if (i_axi_r.last) begin
            ar_out_r[b]   <= 1'b0;
            got_last_r[b] <= 1'b1;
          end
        end

        // Cycles from the last beat to the hand-over, saturating past the bound
        if (last_beat[b]) begin
          wait_r[b] <= WAIT_W'(1);
        end else if (handed[b]) begin
          wait_r[b] <= '0;
        end else if ((wait_r[b] != '0) && (int'(wait_r[b]) <= FWD_BOUND)) begin
          wait_r[b] <= wait_r[b] + 1'b1;
        end
      end
      ar_wait_r <= o_axi_arvalid && !i_axi_arready;
    end
    ar_last_r <= o_axi_ar;
  end

  // Install order. While a buffer waits, the engine hands over one buffer every other cycle, so
  // its wait is twice the number of others handed over so far plus the phase (the engine was
  // busy in the cycle of the last beat). Another buffer handed over in this window needs four
  // fresh beats before it can go first again, and those come no earlier than the fourth cycle of
  // the window (the fifth with the phase). One beat a cycle on R then bounds how many others can
  // go first.
  logic [BUFS-1:0][WAIT_W-1:0] others_r;
  logic [BUFS-1:0][  BUFS-1:0] passed_r;
  logic [BUFS-1:0][WAIT_W-1:0] late_beats_r;
  logic [BUFS-1:0]             phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      others_r     <= '0;
      passed_r     <= '0;
      late_beats_r <= '0;
      phase_r      <= '0;
    end else begin
      for (int b = 0; b < BUFS; b++) begin
        if (last_beat[b]) begin
          others_r[b]     <= '0;
          passed_r[b]     <= '0;
          late_beats_r[b] <= '0;
          phase_r[b]      <= o_fwd.valid;
        end else if (wait_r[b] != '0) begin
          if (o_fwd.valid && (o_fwd.id != AXI_ID_W'(b))) begin
            others_r[b]           <= others_r[b] + 1'b1;
            passed_r[b][o_fwd.id] <= 1'b1;
          end
          if (r_fire && (int'(wait_r[b]) >= 4 + int'(phase_r[b]))) begin
            late_beats_r[b] <= late_beats_r[b] + 1'b1;
          end
        end
      end
    end
  end

  // Beats that the current fill of a buffer has taken, and the earliest wait at which a buffer
  // handed over in the window can be in its state again. Sums stay narrow for the solver.
  localparam int SUM_W = WAIT_W + 2;
  typedef logic [SUM_W-1:0] sum_t;

  function automatic sum_t fill_beats(logic [2:0] state, logic [BEAT_W-1:0] beat);
    case (state)
      ST_DATA: return sum_t'(beat);
      ST_FULL, ST_INST: return sum_t'(AXI_BEATS);
      default: return '0;
    endcase
  endfunction

  function automatic sum_t earliest_wait(logic [2:0] state);
    case (state)
      ST_FREE: return sum_t'(2);
      ST_ADDR: return sum_t'(3);
      default: return sum_t'(4);
    endcase
  endfunction

  // Properties, one bit per buffer or pair
  logic [BUFS-1:0][BUFS-1:0] p_one_owner;
  logic [BUFS-1:0][BUFS-1:0] p_shadow_unique;
  logic [BUFS-1:0]           p_held_live;
  logic [BUFS-1:0]           p_held_line;
  logic [BUFS-1:0]           p_alloc_free;
  logic [BUFS-1:0]           p_progress;
  logic [BUFS-1:0]           p_wait_cadence;
  logic [BUFS-1:0]           p_wait_passed;
  logic [BUFS-1:0]           p_wait_beats;
  logic [BUFS-1:0]           p_wait_others;
  logic [BUFS-1:0]           p_link_state;
  logic [BUFS-1:0]           p_link_beats;
  logic [BUFS-1:0]           p_link_drop;
  logic [BUFS-1:0]           p_link_wait;
  logic                      p_link_ar;
  logic                      p_link_install;
  logic                      p_ar_unique;
  logic                      p_ar_line;
  logic                      p_ar_once;
  logic                      p_ar_format;
  logic                      p_ar_stable;
  logic                      p_fwd_after_last;
  logic                      p_fwd_drop;
  logic                      p_fwd_no_tag_read;
  logic                      p_done_drop;

  for (genvar b = 0; b < BUFS; b++) begin : g_props
    for (genvar c = 0; c < BUFS; c++) begin : g_pair
      if (c > b) begin : g_other
        assign p_one_owner[b][c] = !(live[b] && live[c] && (pline_r[b] == pline_r[c]));
        assign p_shadow_unique[b][c] = !(held_r[b] && held_r[c] && (line_r[b] == line_r[c]));
      end else begin : g_same
        assign p_one_owner[b][c]     = 1'b1;
        assign p_shadow_unique[b][c] = 1'b1;
      end
    end
    assign p_held_live[b]  = held_r[b] == live[b];
    assign p_held_line[b]  = !held_r[b] || (line_r[b] == pline_r[b]);
    assign p_alloc_free[b] = !alloc[b] || !held_r[b];
    assign p_progress[b]   = int'(wait_r[b]) <= FWD_BOUND;

    // Install order, while the buffer waits
    always_comb begin
      sum_t passed;
      sum_t fresh;
      sum_t waited;
      sum_t others;
      sum_t late;
      sum_t phase;
      passed           = '0;
      fresh            = '0;
      waited           = sum_t'(wait_r[b]);
      others           = sum_t'(others_r[b]);
      late             = sum_t'(late_beats_r[b]);
      phase            = sum_t'(phase_r[b]);
      p_wait_passed[b] = !passed_r[b][b];
      for (int c = 0; c < BUFS; c++) begin
        if (passed_r[b][c]) begin
          passed = passed + 1'b1;
          fresh  = fresh + fill_beats(state_r[c], beat_r[c]);
          if (waited < earliest_wait(state_r[c]) + phase) p_wait_passed[b] = 1'b0;
        end
      end
      p_wait_cadence[b] = waited == (others << 1) + sum_t'(o_fwd.valid) + phase;
      p_wait_beats[b] = (passed <= others) && (((others - passed) << 2) + fresh <= late) &&
          ((late == '0) || (late + sum_t'(4) + phase <= waited));
      p_wait_others[b] = int'(others) * 2 + 2 <= FWD_BOUND;
      if (wait_r[b] == '0) begin
        p_wait_cadence[b] = 1'b1;
        p_wait_passed[b]  = 1'b1;
        p_wait_beats[b]   = 1'b1;
        p_wait_others[b]  = 1'b1;
      end
    end

    // The shadow and the buffer's own registers tell the same story
    always_comb begin
      case (state_r[b])
        ST_FREE: p_link_state[b] = !held_r[b] && !ar_out_r[b];
        ST_ADDR: p_link_state[b] = held_r[b] && !ar_sent_r[b] && !ar_out_r[b] && !got_last_r[b];
        ST_DATA: p_link_state[b] = held_r[b] && ar_sent_r[b] && ar_out_r[b] && !got_last_r[b];
        ST_FULL: p_link_state[b] = held_r[b] && got_last_r[b] && !ar_out_r[b];
        ST_INST:
        p_link_state[b] = held_r[b] && got_last_r[b] && !ar_out_r[b] && i0_valid_r &&
            (i0_id_r == AXI_ID_W'(b));
        default: p_link_state[b] = 1'b0;
      endcase
    end
    assign p_link_beats[b] = ((state_r[b] != ST_DATA) || (beats_r[b] == beat_r[b])) &&
        ((state_r[b] != ST_ADDR) || (beat_r[b] == '0));
    assign p_link_drop[b] = !held_r[b] || (fenced_r[b] == dropped_r[b]);
    assign p_link_wait[b] = (wait_r[b] == '0) ||
        (held_r[b] && ((state_r[b] == ST_FULL) || (state_r[b] == ST_INST)));
  end

  assign p_link_ar = (ar_wait_r == ar_lock_r) &&
      (!ar_lock_r || ((state_r[ar_lock_id_r] == ST_ADDR) && (o_axi_ar.id == ar_lock_id_r)));

  assign p_link_install = !i0_valid_r || (state_r[i0_id_r] == ST_INST);

  assign p_ar_unique = !o_axi_arvalid || !ar_out_r[o_axi_ar.id];
  assign p_ar_line = !o_axi_arvalid ||
      (held_r[o_axi_ar.id] && (o_axi_ar.addr[AXI_ADDR_W-1:LINE_OFF_W] == line_r[o_axi_ar.id]));
  assign p_ar_once = !o_axi_arvalid || !ar_sent_r[o_axi_ar.id];
  assign p_ar_format = !o_axi_arvalid ||
      ((o_axi_ar.addr[LINE_OFF_W-1:0] == '0) && (o_axi_ar.len == 8'(AXI_BEATS - 1)) &&
       (o_axi_ar.size == AR_SIZE) && (o_axi_ar.burst == 2'b01));
  // A reset may drop a waiting AR, and a one-cycle reset can end in the cycle checked
  assign p_ar_stable = !ar_wait_r || !i_rst_n || (o_axi_arvalid && (o_axi_ar == ar_last_r));
  assign p_fwd_after_last = !o_fwd.valid || (held_r[o_fwd.id] && got_last_r[o_fwd.id]);
  assign p_fwd_drop = !o_fwd.valid || (o_fwd.dropped == fenced_r[o_fwd.id]);
  assign p_fwd_no_tag_read = !o_fwd.valid || !o_fwd.dropped || !o_tag_read;
  assign p_done_drop = !o_done.valid || (o_done.dropped == fenced_r[o_done.id]);

  // AXI slave rules: beats only for an ID in flight, last on the fourth beat
  logic e_r_in_flight;
  logic e_r_last;
  assign e_r_in_flight = !i_axi_rvalid || ar_out_r[i_axi_r.id];
  assign e_r_last = !i_axi_rvalid || (i_axi_r.last == (beats_r[i_axi_r.id] == BEAT_W'(AXI_BEATS - 1)));

  // Fields no property looks at
  logic unused;
  assign unused = ^{i_req, o_resp, o_fwd, o_done, i_axi_r};

`ifdef FORMAL
  // Proof: the neighbour rules are assumptions
  localparam int LINE_BITS = 4;

  // The progress proof runs once per buffer, because all eight at once are far slower
`ifdef FILL_PROGRESS_BUF
  localparam logic [BUFS-1:0] PROGRESS_BUFS = BUFS'(1) << `FILL_PROGRESS_BUF;
`else
  localparam logic [BUFS-1:0] PROGRESS_BUFS = '1;
`endif

  logic init_r = 1'b1;
  always @(posedge i_clk) init_r <= 1'b0;

  // The buffers only compare and pass on line addresses, so sixteen values cover every equality
  // pattern among the eight held lines and five requests. Fewer free bits keep the solver fast.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (e_r_in_flight);
      assume (e_r_last);
    end
    for (int r = 0; r < IC_FILL_REQS; r++) begin
      assume (i_req[r].pline[IC_PLINE_W-1:LINE_BITS] == '0);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_one_owner : assert (&p_one_owner);
      a_shadow_unique : assert (&p_shadow_unique);
      a_held_live : assert (&p_held_live);
      a_held_line : assert (&p_held_line);
      a_alloc_free : assert (&p_alloc_free);
      a_progress : assert (&(p_progress | ~PROGRESS_BUFS));
      a_wait_cadence : assert (&(p_wait_cadence | ~PROGRESS_BUFS));
      a_wait_passed : assert (&(p_wait_passed | ~PROGRESS_BUFS));
      a_wait_beats : assert (&(p_wait_beats | ~PROGRESS_BUFS));
      a_wait_others : assert (&(p_wait_others | ~PROGRESS_BUFS));
      a_link_state : assert (&p_link_state);
      a_link_beats : assert (&p_link_beats);
      a_link_drop : assert (&p_link_drop);
      a_link_wait : assert (&p_link_wait);
      a_link_ar : assert (p_link_ar);
      a_link_install : assert (p_link_install);
      a_ar_unique : assert (p_ar_unique);
      a_ar_line : assert (p_ar_line);
      a_ar_once : assert (p_ar_once);
      a_ar_format : assert (p_ar_format);
      a_ar_stable : assert (p_ar_stable);
      a_fwd_after_last : assert (p_fwd_after_last);
      a_fwd_drop : assert (p_fwd_drop);
      a_fwd_no_tag_read : assert (p_fwd_no_tag_read);
      a_done_drop : assert (p_done_drop);
    end
  end
`else
  // Simulation: every rule and property is a concurrent assertion
  // The reset input is a register that changes at the clock edge, so the checks stay off for a
  // cycle in which it was sampled low as well as while it is low
  logic rst_n_seen_r;
  logic checks_off;

  always @(posedge i_clk) rst_n_seen_r <= i_rst_n;

`ifdef FORMAL
  assign checks_off = !i_rst_n || !rst_n_seen_r;
`else
  // In simulation the checks also wait for the first reset, because the unit's reset register
  // powers up unknown and a coverage simulator judges disable iff before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  assign checks_off = !i_rst_n || !rst_n_seen_r || !checks_armed;
`endif

  a_r_in_flight :
  assert property (@(posedge i_clk) disable iff (checks_off) e_r_in_flight)
  else $error("fill props: R beat for ID %0d with no AR in flight", i_axi_r.id);

  a_r_last :
  assert property (@(posedge i_clk) disable iff (checks_off) e_r_last)
  else $error("fill props: rlast not on the fourth beat of ID %0d", i_axi_r.id);

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_one_owner)
  else $error("fill props: two live buffers hold one line");

  a_shadow_unique :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_shadow_unique)
  else $error("fill props: two held buffers were given one line");

  a_held_live :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_held_live)
  else $error("fill props: buffer busy state differs from its allocations");

  a_held_line :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_held_line)
  else $error("fill props: a buffer lost its line");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_alloc_free)
  else $error("fill props: buffer allocated while held");

  a_progress :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_progress)
  else $error("fill props: buffer not handed over %0d cycles after its last beat", FWD_BOUND);

  a_wait_cadence :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_wait_cadence)
  else $error("fill props: a waiting buffer missed its turn (%b)", $sampled(p_wait_cadence));

  a_wait_passed :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_wait_passed)
  else
    $error(
        "fill props: a buffer refilled too soon after going first (%b)", $sampled(p_wait_passed)
    );

  a_wait_beats :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_wait_beats)
  else
    $error("fill props: more buffers went first than R beats allow (%b)", $sampled(p_wait_beats));

  a_wait_others :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_wait_others)
  else $error("fill props: too many buffers went first (%b)", $sampled(p_wait_others));

  a_link_state :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_link_state)
  else $error("fill props: buffer state differs from its shadow");

  a_link_beats :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_link_beats)
  else $error("fill props: buffer beat count differs from the beats seen");

  a_link_drop :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_link_drop)
  else $error("fill props: buffer drop flag differs from the fences seen");

  a_link_wait :
  assert property (@(posedge i_clk) disable iff (checks_off) &p_link_wait)
  else $error("fill props: buffer waits for install outside FULL or INST");

  a_link_ar :
  assert property (@(posedge i_clk) disable iff (checks_off) p_link_ar)
  else $error("fill props: AR hold register differs from the AR seen");

  a_link_install :
  assert property (@(posedge i_clk) disable iff (checks_off) p_link_install)
  else $error("fill props: buffer %0d handed over outside INST", i0_id_r);

  a_ar_unique :
  assert property (@(posedge i_clk) disable iff (checks_off) p_ar_unique)
  else $error("fill props: AR with ID %0d already in flight", o_axi_ar.id);

  a_ar_line :
  assert property (@(posedge i_clk) disable iff (checks_off) p_ar_line)
  else $error("fill props: AR with ID %0d is not for its buffer's line", o_axi_ar.id);

  a_ar_once :
  assert property (@(posedge i_clk) disable iff (checks_off) p_ar_once)
  else $error("fill props: second AR for the fill in buffer %0d", o_axi_ar.id);

  a_ar_format :
  assert property (@(posedge i_clk) disable iff (checks_off) p_ar_format)
  else $error("fill props: AR is not one aligned four-beat INCR line");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (checks_off) p_ar_stable)
  else $error("fill props: AR changed before arready");

  a_fwd_after_last :
  assert property (@(posedge i_clk) disable iff (checks_off) p_fwd_after_last)
  else $error("fill props: buffer %0d handed over before its last beat", o_fwd.id);

  a_fwd_drop :
  assert property (@(posedge i_clk) disable iff (checks_off) p_fwd_drop)
  else $error("fill props: buffer %0d drop flag differs from the fences it saw", o_fwd.id);

  a_fwd_no_tag_read :
  assert property (@(posedge i_clk) disable iff (checks_off) p_fwd_no_tag_read)
  else $error("fill props: dropped buffer %0d starts an install", o_fwd.id);

  a_done_drop :
  assert property (@(posedge i_clk) disable iff (checks_off) p_done_drop)
  else $error("fill props: install of buffer %0d ignores a fence", o_done.id);

  // The same bound and handshake written as sequences
  for (genvar b = 0; b < BUFS; b++) begin : g_seq
    a_progress_seq :
    assert property (@(posedge i_clk) disable iff (checks_off)
        last_beat[b] |-> ##[1:FWD_BOUND] handed[b])
    else
      $error("fill props: buffer %0d not handed over %0d cycles after its last beat", b, FWD_BOUND);
  end

  a_ar_stable_seq :
  assert property (@(posedge i_clk) disable iff (checks_off)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_ar
  ))
  else $error("fill props: AR changed before arready");
`endif

endmodule
