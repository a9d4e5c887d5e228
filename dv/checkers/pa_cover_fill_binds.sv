// ============================================================================
// pa_cover_fill_binds.sv : cover binds for the fill path
// ============================================================================

// Full and drained states of a pa_fifo instance
`define PA_COVER_FULL(f) (f.rst_n && !f.flush && !f.in_ready)
`define PA_COVER_DRAIN(f) \
    (f.out_valid && f.out_ready && (f.count == 1) && !(f.in_valid && f.in_ready))

bind pa_fill_path pa_cover_fill_path u_pa_cover_fill_path (
    .clk       (clk),
    .rst_n     (rst_n),
    .ar_full   (`PA_COVER_FULL(u_axi_rd.u_ar_fifo)),
    .ar_drain  (`PA_COVER_DRAIN(u_axi_rd.u_ar_fifo)),
    .ring_full (u_fill_ring.used == FILL_RING_ENTRIES),
    .ring_drain(u_fill_ring.pop && (u_fill_ring.used == 1) && !u_fill_ring.alloc)
);

bind pa_decomp pa_cover_decomp u_pa_cover_decomp (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush || abort),
    .head_pop (ring.head_pop),
    .head_fail(ring.head_hdr_err || ring.head_rd_err),
    .head_mode(ring.head_hdr.mode)
);

bind pa_hdr_cache pa_cover_hdr_cache u_pa_cover_hdr_cache (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_valid  (hdr_rd.rsp_valid),
    .fill_err    (hdr_rd.rsp_err),
    .fill_waiters(wait_vec[fill_mshr]),
    .lk_full     (`PA_COVER_FULL(u_lk_fifo)),
    .lk_drain    (`PA_COVER_DRAIN(u_lk_fifo)),
    .pf_full     (`PA_COVER_FULL(u_pf_fifo)),
    .pf_drain    (`PA_COVER_DRAIN(u_pf_fifo)),
    .hreq_full   (`PA_COVER_FULL(u_hreq_fifo)),
    .hreq_drain  (`PA_COVER_DRAIN(u_hreq_fifo)),
    .tile_full   (`PA_COVER_FULL(u_tile_fifo)),
    .tile_drain  (`PA_COVER_DRAIN(u_tile_fifo))
);

`undef PA_COVER_FULL
`undef PA_COVER_DRAIN
