// ============================================================================
// pa_cover_top_binds.sv : cover binds for the top level and the eyes
// ============================================================================

// Full and drained states of a pa_fifo instance
`define PA_COVER_FULL(f) (f.rst_n && !f.flush && !f.in_ready)
`define PA_COVER_DRAIN(f) \
    (f.out_valid && f.out_ready && (f.count == 1) && !(f.in_valid && f.in_ready))

bind pa_lsr_top pa_cover_top u_pa_cover_top (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .rst_disp_n  (rst_disp_n),
    .psel        (psel),
    .penable     (penable),
    .eye_in_frame(eye_in_frame),
    .arvalid     ({m1_arvalid, m0_arvalid}),
    .arready     ({m1_arready, m0_arready}),
    .rvalid      ({m1_rvalid, m0_rvalid}),
    .rready      ({m1_rready, m0_rready}),
    .rlast       ({m1_rlast, m0_rlast}),
    .rid         ({m1_rid, m0_rid}),
    .rresp       ({m1_rresp, m0_rresp})
);

bind pa_eye pa_cover_eye u_pa_cover_eye (
    .clk       (clk_core),
    .rst_n     (rst_core_n),
    .blend     (u_compositor.accept),
    .covered   (u_compositor.covered),
    .qx        (pix.data.qx),
    .line      (pix.data.line),
    .eol       (pix.data.eol),
    .vact      (cfg.disp.vact),
    .scan_full (`PA_COVER_FULL(u_scan_ahead.u_probe_fifo.u_fifo)),
    .scan_drain(`PA_COVER_DRAIN(u_scan_ahead.u_probe_fifo.u_fifo))
);

`undef PA_COVER_FULL
`undef PA_COVER_DRAIN
