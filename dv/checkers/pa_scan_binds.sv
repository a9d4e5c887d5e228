// ============================================================================
// pa_scan_binds.sv : checker binds for the scan-ahead prefetch
// ============================================================================

bind pa_eye pa_scan_ahead_chk u_pa_scan_ahead_chk (
    .clk        (clk_core),
    .rst_n      (rst_core_n),
    .flush      (eye_frame.flush),
    .run        (eye_frame.run),
    .abort      (eye_frame.abort),
    .hact       (cfg.disp.hact),
    .lead       (u_scan_ahead.lead),
    .issue_probe(u_scan_ahead.issue_probe),
    .walk_y     (u_scan_ahead.walk_y),
    .walk_k     (u_scan_ahead.walk_k),
    .demand_fire(quad.valid && quad.ready),
    .demand_line(quad.data.line),
    .demand_qx  (quad.data.qx),
    .tile_valid (pref.tile_valid),
    .tile_ready (pref.tile_ready),
    .tile_tx    (pref.tile_tx),
    .tile_ty    (pref.tile_ty),
    .tile_drop  (pref.tile_drop),
    .drop_tx    (pref.drop_tx),
    .drop_ty    (pref.drop_ty),
    .drop_seq   (pref.drop_seq),
    .offer_retry(u_scan_ahead.u_issue.offer_retry),
    .offer_y    (u_scan_ahead.u_issue.offer_y),
    .offer_k    (u_scan_ahead.u_issue.offer_k),
    .retry_fill (u_scan_ahead.u_issue.retry_fill),
    .walk_moved (u_scan_ahead.jump),
    .retired    (retire.retired),
    .hdr_valid  (pref.hdr_valid),
    .hdr_ready  (pref.hdr_ready),
    .hdr_tx     (pref.hdr_tx),
    .hdr_ty     (pref.hdr_ty),
    .pf_count   (u_cache.u_dir.u_ctl.pref_count),
    .demand_seen(u_cache.u_dir.u_ctl.demand_seen)
);
