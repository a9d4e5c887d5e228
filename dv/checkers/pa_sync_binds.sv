// ============================================================================
// pa_sync_binds.sv : checker binds for the crossing wrappers
// ============================================================================

bind pa_cross_reset pa_cross_reset_chk u_a_chk (
    .clk        (a_clk),
    .rst_n      (a_rst_n),
    .active     (a_active),
    .clear      (a_clear),
    .request    (a_request),
    .echo       (a_echo),
    .far_request(a_far_request)
);

bind pa_cross_reset pa_cross_reset_chk u_b_chk (
    .clk        (b_clk),
    .rst_n      (b_rst_n),
    .active     (b_active),
    .clear      (b_clear),
    .request    (b_request),
    .echo       (b_echo),
    .far_request(b_far_request)
);

bind pa_gray_sync pa_gray_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_pa_gray_sync_chk (
    .src_clk   (src_clk),
    .src_active(src_active),
    .src_clear (src_clear),
    .src_count (src_count),
    .gray      (gray),
    .dst_clk   (dst_clk),
    .dst_active(dst_active),
    .dst_count (dst_count)
);

bind pa_sync_bus pa_sync_bus_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_pa_sync_bus_chk (
    .dst_clk  (dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_load (dst_load),
    .src_data (src_data),
    .dst_data (dst_data)
);
