// Protocol monitors on the top-level ports of lk_ifu

module lk_ifu_mon
  import lk_pkg::*;
(
           lk_ifu_ports.monitor ports,
    output logic                o_refill_outstanding,
    output logic                o_tlb_outstanding
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int TLB_IDS = 1 << L2TLB_ID_W;
  localparam logic [7:0] LINE_LEN = 8'(AXI_BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  bit refill_busy[IDS];
  logic [AXI_ADDR_W-1:0] refill_line[IDS];
  int refill_beats[IDS];
  bit walk_busy[TLB_IDS];
  bit reset_seen;
  logic [DEC_WIDTH-1:0] held_valid;
  uop_t [DEC_WIDTH-1:0] held_uop;
  bit held;

  // Figures the testbench reports
  int max_refills;
  int max_walks;
  longint refills;
  longint walks;

  initial begin
    max_refills = 0;
    max_walks = 0;
    refills = 0;
    walks = 0;
    reset_seen = 0;
    o_refill_outstanding = 1'b0;
    o_tlb_outstanding = 1'b0;
  end

  // Outstanding flags change after the edge, never at it, because the back end gates its
  // redirect with them and the DUT samples that redirect at the same edge
  task automatic drive_outstanding();
    bit refill_out;
    bit tlb_out;
    refill_out = 1'b0;
    tlb_out = 1'b0;
    foreach (refill_busy[i]) refill_out |= refill_busy[i];
    foreach (walk_busy[i]) tlb_out |= walk_busy[i];
    o_refill_outstanding <= refill_out;
    o_tlb_outstanding <= tlb_out;
  endtask

  task automatic check_ar();
    int id;
    int busy;
    id = int'(ports.ar.id);
    if (ports.ar.len != LINE_LEN || ports.ar.size != BEAT_SIZE || ports.ar.burst != BURST_INCR)
      $error(
          "lk_ifu_mon: AR len %0d size %0d burst %0d is not a line refill",
          ports.ar.len,
          ports.ar.size,
          ports.ar.burst
      );
    if (ports.ar.addr[LINE_OFF_W-1:0] != '0)
      $error("lk_ifu_mon: AR address %h not line aligned", ports.ar.addr);
    if (refill_busy[id]) $error("lk_ifu_mon: AR ID %0d reused while its refill is outstanding", id);
    foreach (refill_busy[i]) begin
      if (refill_busy[i] && refill_line[i][AXI_ADDR_W-1:LINE_OFF_W] == ports.ar.addr[AXI_ADDR_W-1:LINE_OFF_W])
        $error("lk_ifu_mon: line %h held by fill IDs %0d and %0d", ports.ar.addr, i, id);
    end
    refill_busy[id]  = 1;
    refill_line[id]  = ports.ar.addr;
    refill_beats[id] = 0;
    refills++;
    busy = 0;
    foreach (refill_busy[i]) busy += int'(refill_busy[i]);
    if (busy > max_refills) max_refills = busy;
  endtask

  task automatic check_r();
    int id;
    id = int'(ports.r.id);
    if (!refill_busy[id]) begin
      $error("lk_ifu_mon: R beat for ID %0d with no refill outstanding", id);
      return;
    end
    refill_beats[id]++;
    if (ports.r.last != (refill_beats[id] == AXI_BEATS))
      $error("lk_ifu_mon: R ID %0d beat %0d has rlast %0d", id, refill_beats[id], ports.r.last);
    if (refill_beats[id] == AXI_BEATS) refill_busy[id] = 0;
  endtask

  // Every port is closed while the IFU's reset register is low: from the second cycle in
  // which i_rst_n is sampled low through the first cycle in which it is sampled high
  task automatic check_closed();
    if (ports.arvalid) $error("lk_ifu_mon: arvalid during reset");
    if (ports.rready) $error("lk_ifu_mon: rready during reset");
    if (ports.tlb_req_valid) $error("lk_ifu_mon: L2 TLB request during reset");
    if (|ports.uop_valid) $error("lk_ifu_mon: micro-op valid during reset");
  endtask

  always @(posedge ports.clk) begin
    bit closed;
    closed = reset_seen;
    if (closed) check_closed();
    if (!ports.rst_n && ports.arvalid) $error("lk_ifu_mon: arvalid while i_rst_n is low");
    if (!ports.rst_n) begin
      reset_seen = 1;
      foreach (refill_busy[i]) refill_busy[i] = 0;
      foreach (walk_busy[i]) walk_busy[i] = 0;
      held = 0;
    end else begin
      reset_seen = 0;
      if (ports.arvalid && ports.arready) check_ar();
      if (ports.rvalid && ports.rready) check_r();

      if (ports.tlb_req_valid && ports.tlb_req_ready) begin
        int busy;
        if (walk_busy[ports.tlb_req.id])
          $error("lk_ifu_mon: L2 TLB ID %0d reused while outstanding", ports.tlb_req.id);
        walk_busy[ports.tlb_req.id] = 1;
        walks++;
        busy = 0;
        foreach (walk_busy[i]) busy += int'(walk_busy[i]);
        if (busy > max_walks) max_walks = busy;
      end
      // The IFU is still in reset in the first cycle with i_rst_n high and ignores a response
      if (ports.tlb_resp_valid && !closed) begin
        if (!walk_busy[ports.tlb_resp.id])
          $error("lk_ifu_mon: L2 TLB response for idle ID %0d", ports.tlb_resp.id);
        walk_busy[ports.tlb_resp.id] = 0;
      end

      // Lanes contiguous from lane 0
      if ((ports.uop_valid & (ports.uop_valid + 1'b1)) != '0)
        $error("lk_ifu_mon: micro-op lanes not contiguous: %b", ports.uop_valid);

      // Held bundle keeps every valid lane until it moves or a redirect flushes it
      if (held && !ports.redirect_valid) begin
        for (int lane = 0; lane < DEC_WIDTH; lane++) begin
          if (held_valid[lane] && (!ports.uop_valid[lane] || ports.uop[lane] != held_uop[lane]))
            $error(
                "lk_ifu_mon: lane %0d changed under backpressure (pc %h, now valid %0d pc %h)",
                lane,
                held_uop[lane].pc,
                ports.uop_valid[lane],
                ports.uop[lane].pc
            );
        end
      end
      held = |ports.uop_valid && !ports.uop_ready && !ports.redirect_valid;
      held_valid = ports.uop_valid;
      held_uop = ports.uop;
    end
    drive_outstanding();
  end

endmodule
