// ============================================================================
// pa_rd_binds.sv : request hold checker binds for the read clients
// ============================================================================

bind pa_mesh_fetch pa_rd_client_chk u_pa_rd_client_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .withdraw_ok(frame.abort || frame.flush || !frame.run),
    .req_valid  (rd.req_valid),
    .req_ready  (rd.req_ready),
    .req_addr   (rd.req_addr),
    .req_len    (rd.req_len),
    .req_tag    (rd.req_tag)
);

bind pa_layer_fetch pa_rd_client_chk u_pa_rd_client_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .withdraw_ok(frame.abort || frame.flush || !frame.run),
    .req_valid  (rd.req_valid),
    .req_ready  (rd.req_ready),
    .req_addr   (rd.req_addr),
    .req_len    (rd.req_len),
    .req_tag    (rd.req_tag)
);

bind pa_hdr_cache pa_rd_client_chk u_pa_hdr_rd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .withdraw_ok(abort || flush),
    .req_valid  (hdr_rd.req_valid),
    .req_ready  (hdr_rd.req_ready),
    .req_addr   (hdr_rd.req_addr),
    .req_len    (hdr_rd.req_len),
    .req_tag    (hdr_rd.req_tag)
);

bind pa_hdr_cache pa_rd_client_chk u_pa_tile_rd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .withdraw_ok(abort || flush),
    .req_valid  (tile_rd.req_valid),
    .req_ready  (tile_rd.req_ready),
    .req_addr   (tile_rd.req_addr),
    .req_len    (tile_rd.req_len),
    .req_tag    (tile_rd.req_tag)
);

bind pa_dbg_route pa_rd_client_chk u_pa_rd_client_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .withdraw_ok(1'b0),
    .req_valid  (mem.req_valid),
    .req_ready  (mem.req_ready),
    .req_addr   (mem.req_addr),
    .req_len    (mem.req_len),
    .req_tag    (mem.req_tag)
);
