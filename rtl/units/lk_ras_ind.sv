// Return stack with exact recovery and path-indexed indirect targets
module lk_ras_ind
  import lk_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  p0_lookup_t         i_p0,
    input  hist_snap_t   [1:0] i_p0_snap,
    output ind_result_t  [1:0] o_ind,
    output ras_top_t           o_ras_top,
    input  ras_spec_op_t [1:0] i_spec_op,
    input  ras_recover_t       i_recover,
    input  ras_bad_t           i_bad_restart,
    input  ras_commit_t  [1:0] i_commit,
    input  ind_update_t        i_ind_upd,
    output logic               o_ind_upd_room,
    input  walk_t              i_walk
);

  // Reset register
  logic rst_n_r;
  logic open_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // The handshakes are closed by open_r, which is low in exactly the cycles in
  // which rst_n_r is low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= 1'b0;
    else open_r <= 1'b1;
  end

  // Update room, closed while the unit is in reset
  logic upd_room;

  assign o_ind_upd_room = open_r && upd_room;

  lk_ras_ind_stack u_stack (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .o_ras_top    (o_ras_top),
      .i_spec_op    (i_spec_op),
      .i_recover    (i_recover),
      .i_bad_restart(i_bad_restart),
      .i_commit     (i_commit)
  );

  lk_ras_ind_table u_table (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n_r),
      .i_p0      (i_p0),
      .i_p0_snap (i_p0_snap),
      .o_ind     (o_ind),
      .i_ind_upd (i_ind_upd),
      .o_upd_room(upd_room),
      .i_walk    (i_walk)
  );

endmodule
