// ============================================================================
// pa_cache_prop_binds.sv : property checker binds for the cache
// ============================================================================

bind pa_cache pa_sample_prop_chk u_pa_sample_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .discard    (frame.flush || frame.abort),
    .pick       (1'b1),
    .in_valid   (rec_lookup.valid),
    .in_ready   (rec_lookup.ready),
    .in_last    (rec_lookup.data.last),
    .in_wait    (rec_lookup.data.wait_ticket),
    .in_ticket  (rec_lookup.data.ticket),
    .in_tag     ({rec_lookup.data.line, rec_lookup.data.qx}),
    .issued     (retire.issued),
    .done_valid (fill_done.done_valid),
    .done_ticket(fill_done.done_ticket),
    .block      (store_rd.block),
    .store_write(|store_rd.fill_busy),
    .out_valid  (pix_out.valid),
    .out_ready  (pix_out.ready),
    .out_tag    ({pix_out.data.line, pix_out.data.qx})
);

bind pa_tile_dir_half pa_tile_dir_prop_chk u_pa_tile_dir_prop_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc           (do_alloc),
    .retired         (retired),
    .victim_state    (u_slots.st_state[w_set][victim]),
    .victim_held     (u_slots.st_held[w_set][victim]),
    .victim_pin_valid(u_slots.st_pin_valid[w_set][victim]),
    .victim_pin      (u_slots.st_pin[w_set][victim]),
    .read_valid      (r_valid),
    .read_set        (r_set),
    .read_req_set    (r_req.set),
    .read_ways       (r_way),
    .slot_state      (u_slots.st_state),
    .slot_held       (u_slots.st_held),
    .slot_pin_valid  (u_slots.st_pin_valid),
    .slot_pin        (u_slots.st_pin)
);
