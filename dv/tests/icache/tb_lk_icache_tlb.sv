// Translation stub: same-cycle lookups on the page table, misses filled after a delay

module tb_lk_icache_tlb
  import lk_pkg::*;
  import tb_lk_icache_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  tlb_lookup_t [ITLB_PORTS-1:0] i_lookup,
    output tlb_result_t [ITLB_PORTS-1:0] o_result,
    input  tlb_miss_t                    i_miss,
    output logic                         o_miss_ready
);

  typedef struct {
    logic [VPN_W-1:0] vpn;
    longint unsigned  due;
  } pending_t;

  // Knobs set by the test
  int miss_ready_pct = 70;
  int miss_delay_min = 5;
  int miss_delay_max = 30;

  int unsigned rng;
  longint unsigned cycle = 0;
  pending_t pending[$];
  int miss_count;
  int miss_count_vpn[logic [VPN_W-1:0]];
  int unknown_lookups;
  logic ready_r = 1'b0;

  initial rng = $urandom | 32'h1;

  function automatic int unsigned next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic tlb_result_t lookup(tlb_lookup_t request, int unsigned version);
    page_key_t   key;
    tlb_result_t result;
    result = '0;
    if (!request.valid || version == 0) return result;
    key = {request.va_hi, request.vpn};
    if (!page_table.exists(key)) return result;
    if (!page_present[key]) return result;
    result.hit   = 1'b1;
    result.ppn   = page_table[key].ppn;
    result.fault = page_table[key].fault;
    return result;
  endfunction

  // Same-cycle answer
  always_comb begin
    for (int port = 0; port < ITLB_PORTS; port++) begin
      o_result[port] = lookup(i_lookup[port], tlb_version);
    end
  end

  assign o_miss_ready = ready_r && i_rst_n;

  // Lookups of pages outside the table
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int port = 0; port < ITLB_PORTS; port++) begin
        if (i_lookup[port].valid && !page_table.exists(
                {i_lookup[port].va_hi, i_lookup[port].vpn}
            )) begin
          unknown_lookups++;
          $error("tlb: port %0d looked up page %h that no request named", port, {
                 i_lookup[port].va_hi, i_lookup[port].vpn});
        end
      end
    end
  end

  // Misses
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      pending.delete();
      ready_r <= 1'b0;
      reset_present();
    end else begin
      if (i_miss.valid && o_miss_ready) begin
        pending_t entry;
        int span;
        span = miss_delay_max - miss_delay_min + 1;
        entry.vpn = i_miss.vpn;
        entry.due = cycle + longint'(miss_delay_min) + longint'(next_rand()) % longint'(span);
        pending.push_back(entry);
        miss_count++;
        if (miss_count_vpn.exists(i_miss.vpn)) miss_count_vpn[i_miss.vpn]++;
        else miss_count_vpn[i_miss.vpn] = 1;
      end

      for (int index = pending.size() - 1; index >= 0; index--) begin
        if (pending[index].due <= cycle) begin
          for (int hi = 0; hi < 2; hi++) begin
            if (page_table.exists({1'(hi), pending[index].vpn})) begin
              set_present({1'(hi), pending[index].vpn}, 1'b1);
            end
          end
          pending.delete(index);
        end
      end

      ready_r <= (next_rand() % 100) < miss_ready_pct;
    end
  end

endmodule
