// ============================================================================
// pa_pixel_binds.sv : checker binds for the pixel units
// ============================================================================

bind pa_coord_gen pa_coord_gen_chk #(
    .OUT_DEPTH(OutDepth)
) u_pa_coord_gen_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (frame.flush),
    .abort      (frame.abort),
    .quad_valid (quad_out.valid),
    .quad_ready (quad_out.ready),
    .quad_data  (quad_out.data),
    .inflight   (inflight),
    .out_count  (out_count),
    .push       (push),
    .step_pop   (step_pop),
    .step_valid (step_valid),
    .start_pop  (start_pop),
    .start_valid(start_valid),
    .rd_en      (mesh.coord_rd_en),
    .rd_row     (mesh.coord_rd_row),
    .rows_ready (mesh.rows_ready),
    .done       (done)
);

bind pa_persp_div pa_persp_div_chk u_pa_persp_div_chk (
    .clk      (clk),
    .remainder(r1_14),
    .w        (w_d[13]),
    .coarse   (coarse_d[14])
);

bind pa_compositor pa_compositor_chk #(
    .SKID_DEPTH(SkidDepth)
) u_pa_compositor_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (frame.flush),
    .abort      (frame.abort),
    .aborted    (aborted),
    .accept     (accept),
    .covered    (covered),
    .layer_valid(layers.valid),
    .layer_ready(layers.ready),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_data   (out.data),
    .skid_count (skid_count),
    .inflight   (inflight),
    .push       (push)
);
