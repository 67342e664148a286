// Transfers refused through a mid-run reset, with traffic offered by the models

module lk_reset_traffic_mon
  import lk_pkg::*;
(
          lk_ifu_ports.monitor ports,
    input logic                i_retire_valid,
    input logic                i_retire_ready,
    input logic                i_fetch_ready,
    input logic                i_probe_ready,
    input logic                i_pred_enable,
    input logic                i_l0_enable,
    input logic                i_dual_enable
);

  // Every cycle is named from R, the first cycle in which i_rst_n is sampled low, and E, the
  // first in which it is sampled high again. The IFU's reset register is low from R+1 to E.
  bit     active;
  bit     booted;
  logic   rst_n_q;
  bit     in_window;
  int     offset;
  bit     fectl_live;
  bit     ar_waiting;
  bit     require_ar;
  bit     stray_r;

  // Figures of the report
  int     resets;
  int     window_cycles;
  int     offered_cycles;
  int     stray_r_cycles;
  int     closed_cycles;
  int     taken;
  int     ar_waiting_resets;
  longint fectl_checked;
  longint fectl_wrong;

  initial begin
    active = $test$plusargs("RESET_TRAFFIC");
    require_ar = $test$plusargs("REQUIRE_RESET_AR");
    stray_r = $test$plusargs("RESET_STRAY_R");
    booted = 0;
    rst_n_q = 1'b0;
    in_window = 0;
    offset = 0;
    fectl_live = 0;
    ar_waiting = 0;
    ar_waiting_resets = 0;
    resets = 0;
    window_cycles = 0;
    offered_cycles = 0;
    stray_r_cycles = 0;
    closed_cycles = 0;
    taken = 0;
    fectl_checked = 0;
    fectl_wrong = 0;
  end

  function automatic string cycle_name();
    return offset == 0 ? "R" : $sformatf("R+%0d", offset);
  endfunction

  // The IFU works as usual in R, so the models offer only legal transfers there: the readies and
  // a CSR write, and with +RESET_STRAY_R a redirect and a retire. Stray redirects, retires, R
  // beats and L2 TLB responses follow from R+1.
  function automatic bit strays_offered();
    return ports.redirect_valid && i_retire_valid && ports.rvalid && ports.tlb_resp_valid;
  endfunction

  function automatic bit first_offered();
    return ports.redirect_valid && i_retire_valid;
  endfunction

  function automatic bit all_offered();
    bit readies;
    readies = ports.uop_ready && ports.csr_valid && ports.arready && ports.tlb_req_ready;
    if (offset == 0) return readies && (!stray_r || first_offered());
    return readies && strays_offered();
  endfunction

  task automatic fail(string what);
    taken++;
    $error("lk_reset_traffic_mon: %s in %s (i_rst_n %0d at %0t)", what, cycle_name(), ports.rst_n,
           $time);
  endtask

  // Readies between units, closed with the top ports
  task automatic check_closed();
    closed_cycles++;
    if (ports.rready && ports.rvalid) fail("R beat taken");
    else if (ports.rready) fail("o_axi_rready high");
    if (ports.tlb_req_valid) fail("o_l2tlb_req_valid high");
    if (|ports.uop_valid) fail($sformatf("o_uop_valid %b", ports.uop_valid));
    if (i_retire_ready) fail("u_hist.o_retire_ready high");
    if (i_fetch_ready) fail("u_icache.o_fetch_ready high");
    if (i_probe_ready) fail("u_icache.o_probe_ready high");
  endtask

  // fectl holds its reset value from E+1 until a write is taken
  task automatic check_fectl();
    if (ports.csr_valid && ports.csr.addr == CSR_FECTL) fectl_live = 0;
    if (!(i_pred_enable && i_l0_enable && i_dual_enable) && fectl_wrong++ == 0)
      $error(
          "lk_reset_traffic_mon: fectl bits not at their reset value %0d cycles after reset (predictor %0d, L0 %0d, dual %0d enabled)",
          fectl_checked,
          i_pred_enable,
          i_l0_enable,
          i_dual_enable
      );
    fectl_checked++;
  endtask

  always @(posedge ports.clk) begin
    if (active && booted) begin
      // An AR left waiting in R-1 must still be hidden in R
      if (!ports.rst_n && rst_n_q) begin
        in_window = 1;
        offset = 0;
        resets++;
        if (ar_waiting) ar_waiting_resets++;
      end

      if (in_window) begin
        window_cycles++;
        if (offset == 0 && first_offered()) stray_r_cycles++;
        if (all_offered()) offered_cycles++;
        else
          $error(
              "lk_reset_traffic_mon: traffic not offered in %s: uop_ready %0d redirect %0d retire %0d csr %0d arready %0d rvalid %0d tlb_req_ready %0d tlb_resp %0d",
              cycle_name(),
              ports.uop_ready,
              ports.redirect_valid,
              i_retire_valid,
              ports.csr_valid,
              ports.arready,
              ports.rvalid,
              ports.tlb_req_ready,
              ports.tlb_resp_valid
          );
        if (ports.arvalid) fail("o_axi_arvalid high");
        if (!rst_n_q) check_closed();
        if (ports.rst_n) begin
          in_window  = 0;
          fectl_live = 1;
        end else begin
          offset++;
        end
      end else if (fectl_live) begin
        check_fectl();
      end
    end

    if (ports.rst_n && rst_n_q) booted = 1;
    ar_waiting = ports.arvalid && !ports.arready;
    rst_n_q = ports.rst_n;
  end

  final begin
    if (active) begin
      $display(
          "tb_ifu: reset traffic %0d mid-run resets (%0d with an AR waiting), %0d of %0d cycles from R to E with every transfer due offered, %0d R cycles with a redirect and retire, %0d cycles closed from R+1 to E, %0d transfers taken or ports open, fectl checked for %0d cycles after (%0d not at its reset value)",
          resets, ar_waiting_resets, offered_cycles, window_cycles, stray_r_cycles, closed_cycles,
          taken, fectl_checked, fectl_wrong);
      if (resets == 0) $error("lk_reset_traffic_mon: no reset came after the first");
      if (require_ar && ar_waiting_resets == 0)
        $error("lk_reset_traffic_mon: no mid-run reset met an AR waiting for arready");
      if (offered_cycles == 0 || offered_cycles != window_cycles)
        $error("lk_reset_traffic_mon: traffic was not offered in every cycle from R to E");
      if (fectl_checked == 0) $error("lk_reset_traffic_mon: fectl was never checked after reset");
      if (stray_r && stray_r_cycles != resets)
        $error(
            "lk_reset_traffic_mon: a redirect and retire offered in R of %0d of %0d resets only",
            stray_r_cycles,
            resets
        );
    end
  end

endmodule
