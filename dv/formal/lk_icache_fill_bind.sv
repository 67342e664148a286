// Property checker bound into every instance of lk_icache_fill

bind lk_icache_fill lk_icache_fill_props u_fill_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_fence      (i_fence),
    .i_req        (i_req),
    .o_resp       (o_resp),
    .o_alloc      (o_alloc),
    .o_tag_read   (o_tag_read),
    .o_fwd        (o_fwd),
    .o_done       (o_done),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .o_axi_ar     (o_axi_ar),
    .i_axi_rvalid (i_axi_rvalid),
    .o_axi_rready (o_axi_rready),
    .i_axi_r      (i_axi_r),
    .live         (live),
    .pline_r      (pline_r),
    .state_r      (state_r),
    .beat_r       (beat_r),
    .dropped_r    (dropped_r),
    .ar_lock_r    (ar_lock_r),
    .ar_lock_id_r (ar_lock_id_r),
    .i0_valid_r   (i0_valid_r),
    .i0_id_r      (i0_id_r)
);
