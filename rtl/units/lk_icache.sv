// Fetch stages F0 to F2 over the banked instruction cache. F0 takes a restart
// or an FTQ pair into a two-entry fetch queue and reads each pending half-line
// in its own bank, F1 translates, compares tags and selects the way, and F2
// hands the oldest entry to align once all its half-lines hold data or a fault.
// A half-line that misses waits in its entry for a fill buffer, and every
// younger entry waits behind it. F1 also checks the parity of every valid way
// it reads and invalidates bad ways, and a read that would hit one misses.
// The queue with F0 and F2, the F1 checks and the miss path are submodules.
module lk_icache
  import lk_pkg::*;
  import lk_icache_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  redirect_t                     i_redirect,
    input  restart_t                      i_restart,
    input  fetch_req_t                    i_fetch_req,
    output logic                          o_fetch_ready,
    input  probe_t                        i_probe,
    output logic                          o_probe_ready,
    output tlb_lookup_t  [ITLB_PORTS-1:0] o_tlb_lookup,
    input  tlb_result_t  [ITLB_PORTS-1:0] i_tlb_result,
    output tlb_miss_t                     o_tlb_miss,
    input  logic                          i_tlb_miss_ready,
    output fetch_block_t [           1:0] o_block,
    output ftq_idx_t     [           1:0] o_next_ftq,
    input  logic                          i_block_ready,
    output logic                          o_axi_arvalid,
    input  logic                          i_axi_arready,
    output axi_ar_t                       o_axi_ar,
    input  logic                          i_axi_rvalid,
    output logic                          o_axi_rready,
    input  axi_r_t                        i_axi_r,
    output logic                          o_ev_miss,
    output logic                          o_ev_conflict,
    output logic                          o_ev_parity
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

  localparam int HALVES = IC_PAIR_HALVES;

  logic flush;
  logic fence;

  // Fetch queue to F1
  logic [IC_BANKS-1:0] rd_en;
  logic [IC_BANKS-1:0][IC_ROW_W-1:0] rd_row;
  logic [IC_TAG_BANKS-1:0] queue_tag_en;
  logic [IC_TAG_BANKS-1:0] fetch_tag_en;
  logic [IC_TAG_BANKS-1:0][IC_ROW_W-1:0] fetch_tag_row;
  logic f1_valid;
  logic [HALVES-1:0] f1_read;
  pc_t [1:0] f1_start;

  // F1 results
  logic [1:0] tlb_fault;
  logic [1:0] tlb_hit;
  fault_e [1:0] tlb_cause;
  logic [HALVES-1:0] hit;
  logic [HALVES-1:0][IC_HALF_BITS-1:0] half_data;
  way_touch_t [HALVES-1:0] touch;
  way_inval_t [IC_FILL_REQS-1:0] inval;
  logic [IC_FILL_REQS-1:0][IC_SET_W-1:0] meta_set;
  logic [IC_FILL_REQS-1:0][IC_WAYS-1:0] meta_valid;

  // Probe and tag banks
  logic pf1_valid;
  line_t pf1_line;
  logic [IC_TAG_BANKS-1:0] tag_busy;
  logic [IC_TAG_BANKS-1:0] tag_rd_en;
  logic [IC_TAG_BANKS-1:0][IC_ROW_W-1:0] tag_rd_row;

  // Arrays
  logic [IC_BANKS-1:0][IC_WAYS-1:0][IC_HALF_BITS-1:0] ram_data;
  logic [IC_TAG_BANKS-1:0][IC_TAG_RAM_W-1:0] ram_tags;

  // Fill buffers and install
  fill_req_t [IC_FILL_REQS-1:0] fill_req;
  fill_resp_t [IC_FILL_REQS-1:0] fill_resp;
  logic [IC_FILL_REQS-1:0] fill_alloc;
  logic fill_tag_read;
  logic [IC_SET_W-1:0] fill_tag_read_set;
  fill_done_t fill_fwd;
  logic [IC_LINE_BITS-1:0] fill_fwd_line;
  fill_done_t fill_done;
  logic [IC_LINE_BITS-1:0] fill_line;
  logic install;
  logic [IC_WAY_W-1:0] victim_way;
  logic [IC_TAG_RAM_W-1:0] install_tag_row;

  // Handshakes, closed while the unit is in reset
  logic fetch_ready;
  logic probe_ready;
  logic axi_arvalid;
  logic axi_rready;

  assign o_fetch_ready = open_r && fetch_ready;
  assign o_probe_ready = open_r && probe_ready;
  assign o_axi_arvalid = open_r && axi_arvalid;
  assign o_axi_rready = open_r && axi_rready;

  // Redirect and restart
  assign flush = i_redirect.valid || i_restart.valid;
  assign fence = i_redirect.valid && (i_redirect.kind == RD_FENCE_I) && (i_redirect.src == SRC_BE);

  lk_icache_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_flush         (flush),
      .i_restart       (i_restart),
      .i_fetch_req     (i_fetch_req),
      .o_fetch_ready   (fetch_ready),
      .i_tag_busy      (tag_busy),
      .o_rd_en         (rd_en),
      .o_rd_row        (rd_row),
      .o_queue_tag_en  (queue_tag_en),
      .o_fetch_tag_en  (fetch_tag_en),
      .o_fetch_tag_row (fetch_tag_row),
      .o_f1_valid      (f1_valid),
      .o_f1_read       (f1_read),
      .o_f1_start      (f1_start),
      .i_tlb_fault     (tlb_fault),
      .i_tlb_hit       (tlb_hit),
      .i_tlb_cause     (tlb_cause),
      .i_hit           (hit),
      .i_half_data     (half_data),
      .i_fill_resp     (fill_resp[HALVES-1:0]),
      .i_fill_fwd      (fill_fwd),
      .i_fill_fwd_line (fill_fwd_line),
      .i_fill_done     (fill_done),
      .o_tlb_miss      (o_tlb_miss),
      .i_tlb_miss_ready(i_tlb_miss_ready),
      .o_block         (o_block),
      .o_next_ftq      (o_next_ftq),
      .i_block_ready   (i_block_ready),
      .o_ev_miss       (o_ev_miss),
      .o_ev_conflict   (o_ev_conflict)
  );

  lk_icache_miss u_miss (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n_r),
      .i_flush            (flush),
      .i_fence            (fence),
      .i_probe            (i_probe),
      .o_probe_ready      (probe_ready),
      .o_pf1_valid        (pf1_valid),
      .o_pf1_line         (pf1_line),
      .i_queue_tag_en     (queue_tag_en),
      .i_fetch_tag_en     (fetch_tag_en),
      .i_fetch_tag_row    (fetch_tag_row),
      .o_tag_busy         (tag_busy),
      .o_tag_rd_en        (tag_rd_en),
      .o_tag_rd_row       (tag_rd_row),
      .i_ram_tags         (ram_tags),
      .i_fill_tag_read    (fill_tag_read),
      .i_fill_tag_read_set(fill_tag_read_set),
      .i_fill_done        (fill_done),
      .i_fill_line        (fill_line),
      .i_victim_way       (victim_way),
      .o_install          (install),
      .o_install_tag_row  (install_tag_row)
  );

  lk_icache_data u_data (
      .i_clk        (i_clk),
      .i_rd_en      (rd_en),
      .i_rd_row     (rd_row),
      .o_rd_data    (ram_data),
      .i_tag_rd_en  (tag_rd_en),
      .i_tag_rd_row (tag_rd_row),
      .o_tag_rd_data(ram_tags),
      .i_wr_en      (install),
      .i_wr_set     (fill_done.set),
      .i_wr_way     (victim_way),
      .i_wr_line    (fill_line),
      .i_wr_tag_row (install_tag_row)
  );

  lk_icache_check u_check (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_flush     (flush),
      .i_f1_valid  (f1_valid),
      .i_f1_read   (f1_read),
      .i_f1_start  (f1_start),
      .i_pf1_valid (pf1_valid),
      .i_pf1_line  (pf1_line),
      .o_tlb_lookup(o_tlb_lookup),
      .i_tlb_result(i_tlb_result),
      .i_ram_data  (ram_data),
      .i_ram_tags  (ram_tags),
      .o_meta_set  (meta_set),
      .i_meta_valid(meta_valid),
      .o_tlb_fault (tlb_fault),
      .o_tlb_hit   (tlb_hit),
      .o_tlb_cause (tlb_cause),
      .o_hit       (hit),
      .o_half_data (half_data),
      .o_touch     (touch),
      .o_fill_req  (fill_req),
      .o_inval     (inval),
      .o_ev_parity (o_ev_parity)
  );

  lk_icache_meta u_meta (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_clear      (fence),
      .i_rd_set     (meta_set),
      .o_rd_valid   (meta_valid),
      .i_inval      (inval),
      .i_touch      (touch),
      .i_victim_set (fill_done.set),
      .o_victim_way (victim_way),
      .i_install    (install),
      .i_install_set(fill_done.set),
      .i_install_way(victim_way)
  );

  lk_icache_fill u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_fence       (fence),
      .i_alloc_enable(!flush),
      .i_req         (fill_req),
      .o_resp        (fill_resp),
      .o_alloc       (fill_alloc),
      .o_tag_read    (fill_tag_read),
      .o_tag_read_set(fill_tag_read_set),
      .o_fwd         (fill_fwd),
      .o_fwd_line    (fill_fwd_line),
      .o_done        (fill_done),
      .o_done_line   (fill_line),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_ar      (o_axi_ar),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_r       (i_axi_r)
  );

  logic unused_fields;
  assign unused_fields = ^{fill_alloc, fill_resp[IC_PROBE_REQ], i_redirect.ftq, i_redirect.slot,
                           i_redirect.taken, i_redirect.after, i_redirect.refetch,
                           i_redirect.clear_slots, i_redirect.ras_op, i_redirect.target,
                           i_redirect.priv, i_redirect.sfence};

`ifndef SYNTHESIS
  // Assertions judge a cycle only when the unit was out of reset in it. The reset register
  // changes at the clock edge itself, so it alone would arm them at the edge that ends the last
  // reset cycle, and after a one-cycle reset they would judge the stale state of that cycle.
  logic rst_n_seen_r;
  logic checks_off;

  always_ff @(posedge i_clk) rst_n_seen_r <= rst_n_r;

  assign checks_off = !i_rst_n || !rst_n_r || !rst_n_seen_r;

  logic [IC_BANKS-1:0] data_busy;
  for (genvar b = 0; b < IC_BANKS; b++) begin : g_data_busy
    assign data_busy[b] = tag_busy[b>>1];
  end

  a_read_during_write :
  assert property (@(posedge i_clk) disable iff (checks_off) !(|(rd_en & data_busy)))
  else $error("lk_icache: bank read while the install writes it");

  a_tag_read_during_write :
  assert property (@(posedge i_clk) disable iff (checks_off)
      install |-> !tag_rd_en[fill_done.set[1:0]])
  else $error("lk_icache: tag bank read while the install writes it");

  a_no_handshake_in_reset :
  assert property (@(posedge i_clk) !rst_n_r |->
      !o_axi_arvalid && !o_axi_rready && !o_fetch_ready && !o_probe_ready)
  else $error("lk_icache: handshake open while the unit is in reset");
`endif

endmodule
