// Fetch stages F0 to F2: banked instruction cache, fill buffers, AXI refill
module lk_icache
  import lk_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  redirect_t                 i_redirect,
  input  restart_t                  i_restart,
  input  fetch_req_t                i_fetch_req,
  output logic                      o_fetch_ready,
  input  probe_t                    i_probe,
  output logic                      o_probe_ready,
  output tlb_lookup_t [ITLB_PORTS-1:0] o_tlb_lookup,
  input  tlb_result_t [ITLB_PORTS-1:0] i_tlb_result,
  output tlb_miss_t                 o_tlb_miss,
  input  logic                      i_tlb_miss_ready,
  output fetch_block_t [1:0]        o_block,
  input  logic                      i_block_ready,
  output logic                      o_axi_arvalid,
  input  logic                      i_axi_arready,
  output axi_ar_t                   o_axi_ar,
  input  logic                      i_axi_rvalid,
  output logic                      o_axi_rready,
  input  axi_r_t                    i_axi_r,
  output logic                      o_ev_miss,
  output logic                      o_ev_parity
);

endmodule
