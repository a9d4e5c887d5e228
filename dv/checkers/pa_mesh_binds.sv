// ============================================================================
// pa_mesh_binds.sv : checker binds for the mesh fetch
// ============================================================================

bind pa_mesh_fetch pa_mesh_fetch_chk #(
    .RING_DEPTH  (RingDepth),
    .WINDOW_WORDS(WindowWords),
    .ROW_SLOTS   (RowSlots)
) u_pa_mesh_fetch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (frame.flush),
    .run              (frame.run),
    .abort            (frame.abort),
    .mesh_on          (mesh_on),
    .req_valid        (rd.req_valid),
    .req_ready        (rd.req_ready),
    .req_addr         (rd.req_addr),
    .req_len          (rd.req_len),
    .req_tag          (rd.req_tag),
    .rsp_valid        (rd.rsp_valid),
    .rsp_tag          (rd.rsp_tag),
    .tag_busy         (tag_busy),
    .ring_used        (ring_used),
    .ring_write       (beat_write),
    .ring_write_landed(ring_landed[tag_ptr[rsp_index][RingAddrW-1:0]]),
    .ring_read        (ring_read),
    .ring_read_landed (ring_landed[read_ptr[RingAddrW-1:0]]),
    .window_count     (window_count),
    .emit             (emit),
    .extract_row      (extract_row),
    .release_q        (release_q),
    .rows_ready       (rows_ready),
    .mesh_err_evt     (mesh_err_evt),
    .coord_rd_en      (mesh.coord_rd_en),
    .coord_rd_row     (mesh.coord_rd_row),
    .coord_rd_col     (mesh.coord_rd_col),
    .coord_release    (mesh.coord_release),
    .scan_rd_en       (mesh.scan_rd_en),
    .scan_rd_row      (mesh.scan_rd_row),
    .scan_rd_col      (mesh.scan_rd_col)
);
