// Direction tables: base counters per slot
module lk_bp_dir
  import lk_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  p0_lookup_t                    i_p0,
  input  hist_snap_t                    i_p0_snap,
  output logic [1:0][SLOTS-1:0][1:0]    o_ctr,
  input  dir_update_t                   i_upd,
  input  walk_t                         i_walk
);

endmodule
