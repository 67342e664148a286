// Unknown control outputs of the netlist, before the first clock edge, at the end of every reset
// and in every cycle out of reset

module lk_gate_x_mon
  import lk_pkg::*;
(
    lk_ifu_ports.monitor ports
);

  // Control outputs, one name a bit
  localparam int EVENT_W = $bits(events_t);
  localparam int CONTROL_W = DEC_WIDTH + 3 + EVENT_W;

  logic [CONTROL_W-1:0] control;
  string names[CONTROL_W];

  assign control = {
    ports.uop_valid, ports.arvalid, ports.rready, ports.tlb_req_valid, ports.events
  };

  localparam string EVENT_NAMES[EVENT_W] = '{
      "misselect",
      "override",
      "redirect_be",
      "redirect_dec",
      "redirect_align",
      "icache_miss",
      "itlb_miss",
      "parity",
      "bank_conflict"
  };

  initial begin
    int index;
    index = CONTROL_W - 1;
    for (int lane = DEC_WIDTH - 1; lane >= 0; lane--) begin
      names[index--] = $sformatf("o_uop_valid[%0d]", lane);
    end
    names[index--] = "o_axi_arvalid";
    names[index--] = "o_axi_rready";
    names[index--] = "o_l2tlb_req_valid";
    foreach (EVENT_NAMES[e]) names[index--] = {"o_events.", EVENT_NAMES[e]};
  end

  function automatic string unknown_names();
    string list = "";
    for (int bit_index = CONTROL_W - 1; bit_index >= 0; bit_index--)
    if ($isunknown(control[bit_index])) list = {list, " ", names[bit_index]};
    return list;
  endfunction

  int unsigned unknown_at_start = 0;
  int unsigned unknown_in_reset = 0;
  string names_in_reset = "";
  int unsigned resets_ended = 0;
  int unsigned resets_unknown = 0;
  longint unsigned cycles_checked = 0;
  longint unsigned cycles_unknown = 0;
  longint unsigned cycle = 0;
  logic rst_n_before = 1'bx;

  function automatic string all_names();
    string list = "";
    for (int bit_index = CONTROL_W - 1; bit_index >= 0; bit_index--)
    list = {list, " ", names[bit_index]};
    return list;
  endfunction

  // Half a cycle in, before the first clock edge
  initial begin
    #0.5;
    unknown_at_start = $countbits(control, 1'bx, 1'bz);
    $display("tb_ifu: GATE %0d control output bits:%s", CONTROL_W, all_names());
    $display("tb_ifu: GATE %0d of %0d control output bits unknown before the first clock edge:%s",
             unknown_at_start, CONTROL_W, unknown_names());
  end

  // Sampled at the falling edge, once the zero-delay netlist has settled. A reset ends between
  // its last cycle with the reset input low and the first with it high, and both must show every
  // control output known.
  always @(negedge ports.clk) begin
    cycle++;
    if (ports.rst_n === 1'b1 && rst_n_before !== 1'b1) begin
      resets_ended++;
      $display(
          "tb_ifu: GATE reset %0d ends in cycle %0d: %0d control output bits unknown in its last cycle, %0d in the first cycle after it",
          resets_ended, cycle, unknown_in_reset, $countbits(control, 1'bx, 1'bz));
      if (unknown_in_reset != 0 || $isunknown(control)) begin
        resets_unknown++;
        $error("lk_gate_x_mon: control output unknown at the end of reset %0d:%s /%s",
               resets_ended, names_in_reset, unknown_names());
      end
    end
    if (ports.rst_n === 1'b1) begin
      cycles_checked++;
      if ($isunknown(control)) begin
        cycles_unknown++;
        if (cycles_unknown == 1)
          $error(
              "lk_gate_x_mon: control output unknown in cycle %0d out of reset:%s",
              cycle,
              unknown_names()
          );
      end
    end else begin
      unknown_in_reset = $countbits(control, 1'bx, 1'bz);
      names_in_reset   = unknown_names();
    end
    rst_n_before = ports.rst_n;
  end

  final begin
    $display(
        "tb_ifu: GATE %0d resets ended, %0d with an unknown control output; %0d cycles out of reset, %0d with an unknown control output",
        resets_ended, resets_unknown, cycles_checked, cycles_unknown);
    if (resets_ended == 0 || cycles_checked == 0)
      $error("lk_gate_x_mon: no reset ended, so nothing was checked");
  end

endmodule
