// Memory contents, page table and bad lines shared by the icache testbench models

package tb_lk_icache_pkg;
  import lk_pkg::*;

  typedef logic [PADDR_W-LINE_OFF_W-1:0] pline_t;
  typedef logic [VPN_W:0] page_key_t;

  typedef struct {
    logic [PPN_W-1:0] ppn;
    fault_e fault;
  } page_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Memory version, bumped at every fence.i so that stale bytes are seen
  int unsigned epoch;

  page_t page_table[page_key_t];
  bit page_present[page_key_t];
  bit page_present_reset[page_key_t];
  bit bad_line[pline_t];

  // Bumped on every change of page_present, so the stub's lookup logic wakes up
  int unsigned tlb_version;

  function automatic logic [15:0] mem_half(logic [PADDR_W-1:0] pa, int unsigned version);
    logic [63:0] x;
    x = {8'h00, pa[PADDR_W-1:1], 1'b0} ^ (64'(version) * 64'h9E37_79B9_7F4A_7C15);
    x = x ^ (x >> 33);
    x = x * 64'hFF51_AFD7_ED55_8CCD;
    x = x ^ (x >> 29);
    x = x * 64'hC4CE_B9FE_1A85_EC53;
    x = x ^ (x >> 32);
    return x[15:0];
  endfunction

  function automatic page_key_t key_of(pc_t pc);
    return {pc[PC_W-1], pc[VADDR_W-1:PAGE_OFF_W]};
  endfunction

  function automatic void add_page(pc_t page_va, logic [PPN_W-1:0] ppn, fault_e fault, bit present);
    page_key_t key;
    key = key_of(page_va);
    page_table[key] = '{ppn: ppn, fault: fault};
    page_present[key] = present;
    page_present_reset[key] = present;
    tlb_version++;
  endfunction

  function automatic void set_present(page_key_t key, bit present);
    page_present[key] = present;
    tlb_version++;
  endfunction

  // The translation stub is reset with the cache, so it forgets the pages its misses filled
  function automatic void reset_present();
    foreach (page_present_reset[key]) page_present[key] = page_present_reset[key];
    tlb_version++;
  endfunction

  function automatic bit has_page(pc_t pc);
    return page_table.exists(key_of(pc));
  endfunction

  function automatic logic [PADDR_W-1:0] phys_of(pc_t pc);
    page_t page;
    page = page_table[key_of(pc)];
    return {page.ppn[PADDR_W-PAGE_OFF_W-1:0], pc[PAGE_OFF_W-1:0]};
  endfunction

  function automatic fault_e page_fault_of(pc_t pc);
    return page_table[key_of(pc)].fault;
  endfunction

  function automatic pline_t pline_of(logic [PADDR_W-1:0] pa);
    return pa[PADDR_W-1:LINE_OFF_W];
  endfunction

  function automatic bit is_bad_line(logic [PADDR_W-1:0] pa);
    return bad_line.exists(pline_of(pa));
  endfunction

  function automatic int nslots_of(pc_t start);
    if (start[11:5] != 7'h7f) return SLOTS;
    return SLOTS - int'(start[4:1]);
  endfunction

endpackage
