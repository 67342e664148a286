// Fully associative ITLB with L2 TLB misses, PMP and PMA checks
module lk_itlb
  import lk_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_csr_valid,
  input  csr_write_t                i_csr,
  input  priv_e                     i_priv,
  input  redirect_t                 i_redirect,
  output logic                      o_satp_sv39,
  output logic                      o_sv39,
  input  tlb_lookup_t [ITLB_PORTS-1:0] i_lookup,
  output tlb_result_t [ITLB_PORTS-1:0] o_result,
  input  tlb_miss_t                 i_miss,
  output logic                      o_miss_ready,
  output logic                      o_l2_req_valid,
  input  logic                      i_l2_req_ready,
  output l2tlb_req_t                o_l2_req,
  input  logic                      i_l2_resp_valid,
  input  l2tlb_resp_t               i_l2_resp,
  output logic                      o_ev_miss
);

endmodule
