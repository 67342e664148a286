// Whole recovered history and return stack, sampled for the committed-path checks of lk_be_bfm

module lk_recover_mon
  import lk_pkg::*;
  import lk_tb_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input redirect_t                     i_redirect,
    input pred_block_t                   i_p2_pred,
    input ftq_idx_t                      i_wr_idx,
    input logic        [  VIEW_BITS-1:0] i_history,
    input logic        [GHIST_PTR_W-1:0] i_history_ptr,
    input logic        [    PHIST_W-1:0] i_phist,
    input logic        [    IPATH_W-1:0] i_ipath,
    input pc_t         [  RAS_DEPTH-1:0] i_stack,
    input logic        [  RAS_PTR_W-1:0] i_stack_ptr
);

  lk_recover_check check = new();

  longint cycle;
  bit armed;
  longint rd_cycle;
  rd_src_e rd_src;

  // Sampled mid-cycle, so the back end reads this cycle's values at the next rising edge
  always @(negedge i_clk) begin
    commit_state_t seen;
    seen.ghist = '0;
    seen.ghist[VIEW_BITS-1:0] = i_history;
    seen.ptr = i_history_ptr;
    seen.phist = i_phist;
    seen.ipath = i_ipath;
    foreach (seen.ras[p]) seen.ras[p] = i_stack[p];
    seen.top   = i_stack_ptr;
    check.seen = seen;
    check.unknown = "";
    if ($isunknown(i_history)) check.unknown = {check.unknown, " history unknown;"};
    if ($isunknown(i_history_ptr)) check.unknown = {check.unknown, " history pointer unknown;"};
    if ($isunknown(i_phist)) check.unknown = {check.unknown, " phist unknown;"};
    if ($isunknown(i_ipath)) check.unknown = {check.unknown, " ipath unknown;"};
    if ($isunknown(i_stack_ptr)) check.unknown = {check.unknown, " stack pointer unknown;"};
    foreach (i_stack[p])
    if ($isunknown(i_stack[p]))
      check.unknown = {check.unknown, $sformatf(" stack[%0d] unknown;", p)};

    if (!i_rst_n) begin
      check.clear();
      armed = 0;
      cycle = 0;
    end else begin
      cycle++;
      if (i_redirect.valid) begin
        armed = i_redirect.src != SRC_BE;
        rd_cycle = cycle;
        rd_src = i_redirect.src;
      end else if (i_p2_pred.valid) begin
        if (armed) check.hold(i_wr_idx, i_p2_pred.start, rd_cycle, rd_src, seen);
        else check.written(int'(i_wr_idx.entry));
        armed = 0;
      end
    end
  end

endmodule
