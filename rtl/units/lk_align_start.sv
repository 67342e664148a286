// A1 for one fetched block: instruction starts, predecode and compaction order
// We parse the block twice, once with slot 0 starting an instruction and once with slot 0 holding
// the upper half of an instruction begun in the previous block, and A2 picks one when the
// previous block's exit is known. Each slot maps "this slot starts an instruction" to "the next
// slot does", and a four-level prefix over those maps gives every start in both parses at once.
// The block's prediction is read from the FTQ here too, so that A2 finds in a register the room
// the block needs up to its predicted exit.
module lk_align_start
  import lk_pkg::*;
  import lk_align_pkg::*;
(
    input  fetch_block_t        i_block,
    input  ftq_pred_t           i_pred,
    input  logic                i_prev_valid,
    input  pc_t                 i_prev_end,
    input  logic         [15:0] i_prev_half,
    input  fault_e              i_prev_fault,
    output a1_block_t           o_block,
    output pc_t                 o_end_pc,
    output logic         [15:0] o_last_half,
    output fault_e              o_last_fault
);

  localparam int LEVELS = $clog2(SLOTS);

  slot_t                                                            last;
  logic       [SLOTS-1:0]                                           in_block;
  logic       [SLOTS-1:0]                                           is32;
  pc_t        [ADDRS-1:0]                                           addr;
  logic       [ LEVELS:0][     SLOTS-1:0][        1:0]              chain;
  logic       [      1:0][     SLOTS-1:0]                           starts;
  logic       [      1:0][     CANDS-1:0]                           valid;
  logic       [      1:0][     CANDS-1:0][COUNT_W-1:0]              rank;
  logic       [      1:0][      LEVELS:0][  SLOTS-1:0][COUNT_W-1:0] sum;
  logic       [CANDS-1:0][          31:0]                           raw;
  logic       [CANDS-1:0][LINE_LOW_W-1:0]                           last_line;
  slot_type_e [CANDS-1:0]                                           kind;
  pc_t        [CANDS-1:0]                                           target;
  cand_t      [CANDS-1:0]                                           cand;
  logic                                                             unused_valid;
  parse_t     [      1:0]                                           parse;
  logic       [      1:0]                                           straddle;
  logic       [      1:0][     SLOTS-1:0]                           ends;
  slot_type_e [      1:0][     SLOTS-1:0]                           types;
  logic       [      1:0][     SLOTS-1:0][ CAND_W-1:0]              end_cand;
  logic       [      1:0][     SLOTS-1:0][ CAND_W-1:0]              holds;
  logic       [      1:0][     SLOTS-1:0][ CAND_W-1:0]              lane_cand;
  logic       [      1:0]                                           fault;
  logic       [      1:0][    CAND_W-1:0]                           fault_cand;
  logic       [      1:0]                                           fence_i;
  logic       [      1:0][    CAND_W-1:0]                           fence_i_cand;
  logic       [  CANDS-1:0]                                         is_fence_i;

  // Map of slot i: bit s gives whether slot i+1 starts when slot i does (s = 1) or not
  function automatic logic [1:0] slot_map(logic len32);
    return {!len32, 1'b1};
  endfunction

  function automatic logic [1:0] compose(logic [1:0] later, logic [1:0] earlier);
    return {later[earlier[1]], later[earlier[0]]};
  endfunction

  // Valid slots form a prefix of the block
  always_comb begin
    last = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i_block.half_valid[i]) last = slot_t'(i);
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      in_block[i] = (slot_t'(i) <= last);
      is32[i] = (i_block.half[i][1:0] == 2'b11);
    end
  end

  // Slot addresses, addr[k] = start + 2k - 2
  always_comb begin
    for (int k = 0; k < ADDRS; k++) begin
      addr[k] = i_block.start + PC_W'(2 * k - 2);
    end
  end

  // Boundary prefix
  for (genvar i = 0; i < SLOTS; i++) begin : g_map
    assign chain[0][i] = slot_map(is32[i]);
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_chain
    for (genvar i = 0; i < SLOTS; i++) begin : g_slot
      if (i >= (1 << level)) begin : g_join
        assign chain[level+1][i] = compose(chain[level][i], chain[level][i-(1<<level)]);
      end else begin : g_pass
        assign chain[level+1][i] = chain[level][i];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      starts[c][0] = (c == 0);
      for (int i = 1; i < SLOTS; i++) starts[c][i] = chain[LEVELS][i-1][c==0];
    end
  end

  // Candidates
  assign raw[0] = {i_block.half[0], i_prev_half};
  assign last_line[0] = addr[1][LINE_OFF_W+:LINE_LOW_W];

  for (genvar i = 0; i < SLOTS; i++) begin : g_raw
    if (i < SLOTS - 1) begin : g_inner
      assign raw[i+1] = {is32[i] ? i_block.half[i+1] : 16'h0000, i_block.half[i]};
    end else begin : g_edge
      assign raw[i+1] = {16'h0000, i_block.half[i]};
    end
    assign last_line[i+1] = is32[i] ? addr[i+2][LINE_OFF_W+:LINE_LOW_W] :
        addr[i+1][LINE_OFF_W+:LINE_LOW_W];
  end

  for (genvar p = 0; p < CANDS; p++) begin : g_predecode
    lk_align_predecode #(
        .OFFSET(2 * p - 2)
    ) u_predecode (
        .i_raw      (raw[p]),
        .i_start    (i_block.start),
        .i_last_line(last_line[p]),
        .o_kind     (kind[p]),
        .o_target   (target[p]),
        .o_fence_i  (is_fence_i[p])
    );
  end

  // Fault codes: a faulted instruction is never taken for a control transfer
  always_comb begin
    cand[0].len32 = 1'b1;
    cand[0].target = target[0];
    cand[0].exc = '0;
    if (i_prev_fault != FAULT_NONE) begin
      cand[0].exc = '{valid: 1'b1, cause: fault_cause(i_prev_fault), upper: 1'b0};
    end else if (i_block.fault[0] != FAULT_NONE) begin
      cand[0].exc = '{valid: 1'b1, cause: fault_cause(i_block.fault[0]), upper: 1'b1};
    end
    cand[0].kind = cand[0].exc.valid ? SLOT_NONE : kind[0];
    cand[0].fence_i = !cand[0].exc.valid && is_fence_i[0];
    for (int i = 0; i < SLOTS; i++) begin
      cand[i+1].len32 = is32[i];
      cand[i+1].target = target[i+1];
      cand[i+1].exc = '0;
      if (i_block.fault[i] != FAULT_NONE) begin
        cand[i+1].exc = '{valid: 1'b1, cause: fault_cause(i_block.fault[i]), upper: 1'b0};
      end else if (is32[i] && (i < SLOTS - 1) && (i_block.fault[(i+1)%SLOTS] != FAULT_NONE)) begin
        cand[i+1].exc = '{
            valid: 1'b1,
            cause: fault_cause(i_block.fault[(i+1)%SLOTS]),
            upper: 1'b1
        };
      end
      cand[i+1].kind = cand[i+1].exc.valid ? SLOT_NONE : kind[i+1];
      cand[i+1].fence_i = !cand[i+1].exc.valid && is_fence_i[i+1];
    end
  end

  // Instructions of each parse. A full-size start in the last slot belongs to the next block.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      valid[c][0] = (c == 1);
      for (int i = 0; i < SLOTS; i++) begin
        valid[c][i+1] = starts[c][i] && in_block[i] && !(is32[i] && (slot_t'(i) == last));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      straddle[c] = starts[c][last] && is32[last];
      for (int j = 0; j < SLOTS; j++) begin
        ends[c][j] = (valid[c][j+1] && !is32[j]) ||
            ((j == 0) ? (c == 1) : (valid[c][j] && is32[(j+SLOTS-1)%SLOTS]));
        if ((j == 0) && (c == 1)) begin
          end_cand[c][j] = '0;
          holds[c][j] = '0;
        end else begin
          end_cand[c][j] = (valid[c][j+1] && !is32[j]) ? CAND_W'(j + 1) : CAND_W'(j);
          holds[c][j] = starts[c][j] ? CAND_W'(j + 1) : CAND_W'(j);
        end
        types[c][j] = ends[c][j] ? cand[end_cand[c][j]].kind : SLOT_NONE;
      end
    end
  end

  // Instructions ending at or before each slot, as a four-level prefix sum
  for (genvar c = 0; c < 2; c++) begin : g_sum
    for (genvar j = 0; j < SLOTS; j++) begin : g_leaf
      assign sum[c][0][j] = COUNT_W'(ends[c][j]);
    end
    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      for (genvar j = 0; j < SLOTS; j++) begin : g_slot
        if (j >= (1 << level)) begin : g_add
          assign sum[c][level+1][j] = sum[c][level][j] + sum[c][level][j-(1<<level)];
        end else begin : g_pass
          assign sum[c][level+1][j] = sum[c][level][j];
        end
      end
    end
  end

  // Lane of each instruction and the candidate in each lane
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      rank[c][0] = '0;
      rank[c][1] = '0;
      for (int i = 1; i < SLOTS; i++) rank[c][i+1] = sum[c][LEVELS][i-1];
      for (int lane = 0; lane < SLOTS; lane++) begin
        lane_cand[c][lane] = '0;
        for (int p = 0; p < CANDS; p++) begin
          if (valid[c][p] && (rank[c][p] == COUNT_W'(lane))) begin
            lane_cand[c][lane] = lane_cand[c][lane] | CAND_W'(p);
          end
        end
      end
    end
  end

  // First faulted instruction
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      fault[c] = 1'b0;
      fault_cand[c] = '0;
      for (int p = CANDS - 1; p >= 0; p--) begin
        if (valid[c][p] && cand[p].exc.valid) begin
          fault[c] = 1'b1;
          fault_cand[c] = CAND_W'(p);
        end
      end
    end
  end

  // First fence.i
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      fence_i[c] = 1'b0;
      fence_i_cand[c] = '0;
      for (int p = CANDS - 1; p >= 0; p--) begin
        if (valid[c][p] && cand[p].fence_i) begin
          fence_i[c] = 1'b1;
          fence_i_cand[c] = CAND_W'(p);
        end
      end
    end
  end

  // Block fields
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      parse[c] = '{
          ends: ends[c],
          types: types[c],
          end_cand: end_cand[c],
          holds: holds[c],
          count_le: sum[c][LEVELS],
          lane_cand: lane_cand[c],
          straddle: straddle[c],
          fault: fault[c],
          fault_cand: fault_cand[c],
          fence_i: fence_i[c],
          fence_i_cand: fence_i_cand[c]
      };
    end
  end

  assign o_block.cand = cand;
  assign o_block.parse = parse;
  assign o_block.ftq = i_block.ftq;
  assign o_block.start = i_block.start;
  assign o_block.last = last;
  assign o_block.contig = i_prev_valid && (i_block.start == i_prev_end);
  assign o_block.half = i_block.half;
  assign o_block.first_half = i_prev_half;
  assign o_block.pred = i_pred;
  for (genvar c = 0; c < 2; c++) begin : g_need
    assign o_block.need[c] = room_need(
        sum[c][LEVELS], ends[c], last, i_pred.exit_valid, i_pred.exit_slot
    );
  end

  assign o_end_pc = addr[last+2];
  assign unused_valid = i_block.valid;
  assign o_last_half = i_block.half[last];
  assign o_last_fault = i_block.fault[last];

endmodule
