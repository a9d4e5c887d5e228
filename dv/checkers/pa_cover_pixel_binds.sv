// ============================================================================
// pa_cover_pixel_binds.sv : cover binds for the coordinate and layer units
// ============================================================================

// Full and drained states of a pa_fifo instance
`define PA_COVER_FULL(f) (f.rst_n && !f.flush && !f.in_ready)
`define PA_COVER_DRAIN(f) \
    (f.out_valid && f.out_ready && (f.count == 1) && !(f.in_valid && f.in_ready))

bind pa_compositor pa_cover_compositor u_pa_cover_compositor (
    .clk          (clk),
    .rst_n        (rst_n),
    .dither       (cfg.dither),
    .quad_out     (out.valid && out.ready),
    .blend        (accept),
    .covered      (covered),
    .layer_missing(layer_missing),
    .skid_full    (`PA_COVER_FULL(u_ctrl.u_skid)),
    .skid_drain   (`PA_COVER_DRAIN(u_ctrl.u_skid))
);

bind pa_coord_gen pa_cover_coord_gen u_pa_cover_coord_gen (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_full   (`PA_COVER_FULL(u_out.u_out_fifo)),
    .out_drain  (`PA_COVER_DRAIN(u_out.u_out_fifo)),
    .step_full  (`PA_COVER_FULL(u_walk.u_records.u_step_fifo)),
    .step_drain (`PA_COVER_DRAIN(u_walk.u_records.u_step_fifo)),
    .start_held (u_walk.u_records.start_count != 0 && !u_walk.step_room),
    .start_drain(`PA_COVER_DRAIN(u_walk.u_records.u_start_fifo))
);

bind pa_layer_fetch pa_cover_layer_fetch u_pa_cover_layer_fetch (
    .clk      (clk),
    .rst_n    (rst_n),
    .fifo_full({
      req_act[2] && (32'(used[2]) + 32'(len[2]) > FifoDepth),
      req_act[1] && (32'(used[1]) + 32'(len[1]) > FifoDepth),
      req_act[0] && (32'(used[0]) + 32'(len[0]) > FifoDepth)
    }),
    .out_full ({
      `PA_COVER_FULL(g_layer[2].u_out),
      `PA_COVER_FULL(g_layer[1].u_out),
      `PA_COVER_FULL(g_layer[0].u_out)
    }),
    .out_drain({
      `PA_COVER_DRAIN(g_layer[2].u_out),
      `PA_COVER_DRAIN(g_layer[1].u_out),
      `PA_COVER_DRAIN(g_layer[0].u_out)
    })
);

`undef PA_COVER_FULL
`undef PA_COVER_DRAIN
