// PMP registers and the page-granular fetch check for every ITLB lookup port
module lk_itlb_pmp
  import lk_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_csr_valid,
    input  csr_write_t                             i_csr,
    input  priv_e                                  i_priv,
    input  logic       [ITLB_PORTS-1:0][PPN_W-1:0] i_page,
    output logic       [ITLB_PORTS-1:0]            o_ok
);

  localparam int CFG_W = 8;
  localparam int ADDR_W = 54;
  localparam int GRAIN_W = 10;
  localparam int CFG_PER_REG = 8;
  localparam logic [11:0] CSR_PMPCFG2 = CSR_PMPCFG0 + 12'd2;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    pmp_mode_e  mode;
    logic       x;
    logic       w;
    logic       r;
  } pmp_cfg_t;

  pmp_cfg_t [PMP_ENTRIES-1:0]             cfg_r;
  logic     [PMP_ENTRIES-1:0][ADDR_W-1:0] addr_r;
  logic     [PMP_ENTRIES-1:0]             addr_frozen;

  // A locked TOR entry also freezes the address below it
  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      addr_frozen[i] = cfg_r[i].lock;
      if (i + 1 < PMP_ENTRIES) begin
        addr_frozen[i] = addr_frozen[i] || (cfg_r[(i+1)%PMP_ENTRIES].lock &&
                                            cfg_r[(i+1)%PMP_ENTRIES].mode == PMP_TOR);
      end
    end
  end

  // CSR writes, skipping locked entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r  <= '0;
      addr_r <= '0;
    end else if (i_csr_valid) begin
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        if (!cfg_r[i].lock) begin
          if ((i < CFG_PER_REG && i_csr.addr == CSR_PMPCFG0) ||
              (i >= CFG_PER_REG && i_csr.addr == CSR_PMPCFG2)) begin
            cfg_r[i] <= i_csr.data[(i%CFG_PER_REG)*CFG_W+:CFG_W];
          end
        end
      end
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        if (!addr_frozen[i] && i_csr.addr == CSR_PMPADDR0 + 12'(i)) begin
          addr_r[i] <= i_csr.data[ADDR_W-1:0];
        end
      end
    end
  end

  // Region bounds in 4 KiB pages
  logic [PMP_ENTRIES-1:0][PPN_W-1:0] page_base;
  logic [PMP_ENTRIES-1:0][PPN_W-1:0] page_low;
  logic [PMP_ENTRIES-1:0][PPN_W-1:0] page_ignore;

  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      logic [ADDR_W-1:0] ones_below;
      page_base[i] = addr_r[i][ADDR_W-1:GRAIN_W];
      page_low[i] = (i == 0) ? '0 : addr_r[(i==0)?0 : i-1][ADDR_W-1:GRAIN_W];

      // NAPOT: the grain forces the low nine bits to ones
      ones_below = '0;
      ones_below[GRAIN_W-1] = 1'b1;
      for (int b = GRAIN_W; b < ADDR_W; b++) begin
        ones_below[b] = ones_below[b-1] & addr_r[i][b-1];
      end
      page_ignore[i] = ones_below[ADDR_W-1:GRAIN_W];
    end
  end

  // Lowest matching entry decides
  always_comb begin
    for (int k = 0; k < ITLB_PORTS; k++) begin
      logic found;
      found   = 1'b0;
      o_ok[k] = (i_priv == PRIV_M);
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        logic match;
        case (cfg_r[i].mode)
          PMP_TOR:   match = (i_page[k] >= page_low[i]) && (i_page[k] < page_base[i]);
          PMP_NA4:   match = (i_page[k] == page_base[i]);
          PMP_NAPOT: match = ((i_page[k] ^ page_base[i]) & ~page_ignore[i]) == '0;
          default:   match = 1'b0;
        endcase
        if (match && !found) begin
          found   = 1'b1;
          o_ok[k] = (i_priv == PRIV_M && !cfg_r[i].lock) || cfg_r[i].x;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Checks start at the first reset, because the unit's reset register powers up unknown and
  // a coverage simulator judges disable iff on the values before the clock edge
  bit checks_armed;

  initial checks_armed = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_armed <= 1'b1;

  // A locked entry keeps its configuration, judged from a cycle out of reset as in
  // lk_icache_fill's a_ar_stable
  for (genvar i = 0; i < PMP_ENTRIES; i++) begin : g_lock_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_armed) i_rst_n && cfg_r[i].lock |=> $stable(
        cfg_r[i]
    ) && $stable(
        addr_r[i]
    ))
    else $error("locked PMP entry %0d changed", i);
  end
`endif

endmodule
