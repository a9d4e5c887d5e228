// ============================================================================
// tb_scan_binds.sv : scan-ahead checker bound into the unit alone
// ============================================================================

// The directory is a testbench model here, so the prefetched-slot count is
// tied to zero and the cap assertion is exercised only at the top level.
bind pa_scan_ahead pa_scan_ahead_chk u_pa_scan_ahead_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (frame.flush),
    .run        (frame.run),
    .abort      (frame.abort),
    .hact       (disp.hact),
    .lead       (lead),
    .issue_probe(issue_probe),
    .walk_y     (walk_y),
    .walk_k     (walk_k),
    .demand_fire(demand.valid && demand.ready),
    .demand_line(demand.data.line),
    .demand_qx  (demand.data.qx),
    .tile_valid (pref.tile_valid),
    .tile_ready (pref.tile_ready),
    .tile_tx    (pref.tile_tx),
    .tile_ty    (pref.tile_ty),
    .tile_drop  (pref.tile_drop),
    .drop_tx    (pref.drop_tx),
    .drop_ty    (pref.drop_ty),
    .drop_seq   (pref.drop_seq),
    .offer_retry(u_issue.offer_retry),
    .offer_y    (u_issue.offer_y),
    .offer_k    (u_issue.offer_k),
    .retry_fill (u_issue.retry_fill),
    .walk_moved (jump),
    .retired    (retire.retired),
    .hdr_valid  (pref.hdr_valid),
    .hdr_ready  (pref.hdr_ready),
    .hdr_tx     (pref.hdr_tx),
    .hdr_ty     (pref.hdr_ty),
    .pf_count   ('0)
);
