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

bind pa_layer_fetch pa_layer_fetch_chk #(
    .FIFO_DEPTH(FifoDepth)
) u_pa_layer_fetch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (frame.flush),
    .run        (frame.run),
    .abort      (frame.abort),
    .cfg        (cfg),
    .disp       (disp),
    .req_valid  (rd.req_valid),
    .req_ready  (rd.req_ready),
    .req_addr   (rd.req_addr),
    .req_len    (rd.req_len),
    .req_tag    (rd.req_tag),
    .rsp_valid  (rd.rsp_valid),
    .rsp_tag    (rd.rsp_tag),
    .rsp_last   (rd.rsp_last),
    .layer_valid(layers.valid),
    .layer_ready(layers.ready),
    .used       ({used[2], used[1], used[0]}),
    .rd_ptr     ({g_layer[2].rd_ptr, g_layer[1].rd_ptr, g_layer[0].rd_ptr}),
    .ram_we     ({g_layer[2].ram_we, g_layer[1].ram_we, g_layer[0].ram_we}),
    .wr_addr    (wr_addr),
    .issue      (issue),
    .choice     (choice),
    .choice_len (choice_len),
    .eligible   (eligible),
    .len        ({len[2], len[1], len[0]})
);
