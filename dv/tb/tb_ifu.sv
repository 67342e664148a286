// Top-level testbench of lk_ifu

module tb_ifu;
  import lk_pkg::*;

  `include "lk_tb_driver.svh"

  // Whole recovered history and stack, compared by the back end with the committed path
  lk_recover_mon u_recover (
      .i_clk        (ports.clk),
      .i_rst_n      (ports.rst_n),
      .i_redirect   (win_redirect),
      .i_p2_pred    (p2_pred[0]),
      .i_wr_idx     (wr_idx),
      .i_history    (u_dut.u_hist.u_ghist.history_view),
      .i_history_ptr(u_dut.u_hist.u_ghist.ptr_r),
      .i_phist      (u_dut.u_hist.u_ghist.held_r.snap.phist),
      .i_ipath      (u_dut.u_hist.u_ghist.held_r.snap.ipath),
      .i_stack      (u_dut.u_ras_ind.u_stack.stack_view),
      .i_stack_ptr  (u_dut.u_ras_ind.u_stack.spec_ptr_r)
  );

  initial u_be.recover = u_recover.check;

  // Port closing around a reset, from the specification's cycles
  lk_reset_traffic_mon u_reset_traffic (
      .ports         (ports),
      .i_retire_valid(retire_valid),
      .i_retire_ready(u_dut.u_hist.o_retire_ready),
      .i_fetch_ready (u_dut.u_icache.o_fetch_ready),
      .i_probe_ready (u_dut.u_icache.o_probe_ready),
      .i_pred_enable (u_dut.u_hist.o_pred_enable),
      .i_l0_enable   (u_dut.u_hist.o_l0_enable),
      .i_dual_enable (u_dut.u_hist.o_dual_enable)
  );

  // Room rule of the table updates, at the unit ports
  lk_upd_room_mon u_upd_room (
      .i_clk         (ports.clk),
      .i_rst_n       (u_dut.u_hist.i_rst_n),
      .i_p0          (u_dut.u_hist.o_p0),
      .i_walk        (u_dut.u_hist.o_walk),
      .i_retire      (u_dut.u_hist.i_retire),
      .i_retire_ready(u_dut.u_hist.o_retire_ready),
      .i_dir_upd     (u_dut.u_bp_dir.i_upd),
      .i_btb_upd     (u_dut.u_btb.i_upd),
      .i_ind_upd     (u_dut.u_ras_ind.i_ind_upd),
      .i_dir_room    (u_dut.u_bp_dir.o_upd_room),
      .i_btb_room    (u_dut.u_btb.o_upd_room),
      .i_ind_room    (u_dut.u_ras_ind.o_ind_upd_room)
  );

  final begin
    int unsigned taken;
    int unsigned refused;
    int unsigned failed;
    u_upd_room.report(taken, refused, failed);
  end

  // Parity flips into the cache arrays and the parity event checks
  bind lk_icache lk_icache_arrays u_tb_arrays ();

  lk_parity_inject u_parity (
      .ports    (ports),
      .i_p2_pred(p2_pred)
  );

  // Mispredictions per branch, for the end-of-run report
  lk_branch_prof u_branch_prof (
      .i_clk           (ports.clk),
      .i_rst_n         (ports.rst_n),
      .i_measure       (u_be.rate_start_cycle >= 0),
      .i_uop           (ports.uop),
      .i_uop_valid     (ports.uop_valid),
      .i_uop_ready     (ports.uop_ready),
      .i_redirect_valid(ports.redirect_valid),
      .i_redirect      (ports.redirect),
      .i_p2_pred       (p2_pred),
      .i_wr_idx        (wr_idx),
      .i_retire        (u_dut.u_hist.i_retire),
      .i_retire_ready  (u_dut.u_hist.o_retire_ready)
  );

  // Misselect rate and lost cycles for the rate runs
  lk_rate_mon u_rate_mon (
      .i_clk               (ports.clk),
      .i_rst_n             (ports.rst_n),
      .i_measure           (u_be.rate_start_cycle >= 0),
      .i_uop               (ports.uop),
      .i_uop_valid         (ports.uop_valid),
      .i_uop_ready         (ports.uop_ready),
      .i_redirect_valid    (ports.redirect_valid),
      .i_events            (ports.events),
      .i_refill_outstanding(refill_outstanding),
      .i_redirect          (win_redirect),
      .i_p2                (p2),
      .i_p2_pred           (p2_pred),
      .i_wr_idx            (wr_idx),
      .i_correct           (correct),
      .i_ftq_stall         (ftq_stall),
      .i_retire_ready      (u_dut.u_hist.o_retire_ready),
      .i_update_hold       (u_dut.u_hist.upd_hold),
      .i_ms_valid          (model_misselect),
      .i_ms_restart        (model_misselect_restart),
      .i_ms_history        (model_misselect_history),
      .i_ms_cause          (model_misselect_cause)
  );

  // Overrides by cause and restart cost for the rate runs
  lk_override_mon u_override_mon (
      .i_clk        (ports.clk),
      .i_rst_n      (ports.rst_n),
      .i_measure    (u_be.rate_start_cycle >= 0),
      .i_dual_enable(dual_enable),
      .i_p2         (p2),
      .i_p2_claim   (u_dut.u_hist.o_p2_claim),
      .i_correct    (correct),
      .i_l0_write   (l0_write),
      .i_l0_flush   (u_dut.u_btb.i_walk.valid),
      .i_redirect   (win_redirect),
      .i_restart    (restart),
      .i_p2_pred    (p2_pred),
      .i_sel        (sel)
  );

  // What follows each fence.i in the rate runs
  lk_fence_mon u_fence_mon (
      .ports           (ports),
      .i_measure       (u_be.rate_start_cycle >= 0),
      .i_matched       (u_be.matched),
      .i_win_redirect  (win_redirect),
      .i_align_redirect(align_redirect),
      .i_p2_pred       (p2_pred),
      .i_wr_idx        (wr_idx)
  );

endmodule
