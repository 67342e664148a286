// Reset sequence, trap handler, code patches and L2 TLB notes of both top-level testbenches,
// included inside the testbench module

  localparam int RESET_CYCLES = 8;
  localparam int RESET_WAIT_MAX = 400;

  // Reset, then an optional second reset in mid-traffic, with the images loaded again because
  // the golden path starts over
  int reset_at;
  int reset_len;
  bit require_reset_outstanding;
  bit reset_met_refill;
  bit reset_met_walk;
  logic [VPN_W-1:0] fault_vpn;

  initial begin
    boot_pc   = BOOT_PC_DEFAULT;
    reset_at  = 0;
    reset_len = 4;
    void'($value$plusargs("BOOT_PC=%h", boot_pc));
    void'($value$plusargs("RESET_AT=%d", reset_at));
    void'($value$plusargs("RESET_LEN=%d", reset_len));
    require_reset_outstanding = $test$plusargs("REQUIRE_RESET_OUTSTANDING");
    reset_met_refill = 0;
    reset_met_walk = 0;

    ports.rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge ports.clk);
    ports.rst_n <= 1'b1;

    if (reset_at > 0) begin
      repeat (reset_at) @(posedge ports.clk);
      // Wait for a refill or walk in flight, so the reset cuts into traffic
      for (int i = 0; i < RESET_WAIT_MAX && !(refill_outstanding || tlb_outstanding); i++)
      @(posedge ports.clk);
      reset_met_refill = refill_outstanding;
      reset_met_walk   = tlb_outstanding;
      $display(
          "tb_ifu: reset in mid-traffic at %0t, refill outstanding %0d, L2 TLB walk outstanding %0d",
          $time, reset_met_refill, reset_met_walk);
      if (require_reset_outstanding && !(reset_met_refill || reset_met_walk)) begin
        $display("tb_ifu: FAIL no refill or walk outstanding at the mid-traffic reset");
        $fatal(1, "no refill or walk outstanding at the mid-traffic reset");
      end
      ports.rst_n <= 1'b0;
      @(negedge ports.clk);
      u_be.load_image();
      u_mem.load(u_be.image_path);
      install_handler();
      repeat (reset_len) @(posedge ports.clk);
      ports.rst_n <= 1'b1;
    end
  end

  task automatic install_handler();
    if (u_be.handler_installed) begin
      foreach (u_be.DEFAULT_HANDLER_WORDS[i]) begin
        for (int b = 0; b < 4; b++)
        u_mem.write_byte(u_be.handler_addr + 64'(4 * i + b), u_be.DEFAULT_HANDLER_WORDS[i][8*b+:8]);
      end
    end
  endtask

  // Handler words, code patches and satp writes reach the memory and L2 TLB models between edges
  initial begin
    @(negedge ports.clk);
    install_handler();
    if ($value$plusargs("TLB_FAULT_VPN=%h", fault_vpn)) u_l2tlb.inject_fault(fault_vpn);
  end

  // sfence.vma and satp writes as the ports carry them, for the L2 TLB page rule
  always @(negedge ports.clk) begin
    if (ports.rst_n && ports.redirect_valid && ports.redirect.kind == RD_SFENCE)
      u_l2tlb.note_sfence(ports.redirect.sfence);
    if (ports.rst_n && ports.csr_valid && ports.csr.addr == CSR_SATP) u_l2tlb.note_satp();
  end

  always @(negedge ports.clk) begin
    while (u_be.patch_out.size() != 0) u_mem.apply_patch(u_be.patch_out.pop_front());
    while (u_be.satp_out.size() != 0) u_l2tlb.set_satp(u_be.satp_out.pop_front());
  end
