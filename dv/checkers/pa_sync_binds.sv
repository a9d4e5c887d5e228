// ============================================================================
// pa_sync_binds.sv : checker binds for the reset handshake of a crossing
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
