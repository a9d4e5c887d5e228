// ============================================================================
// pa_cache_binds.sv : checker binds for the tile cache units
// ============================================================================

bind pa_tile_dir_half pa_tile_dir_chk #(
    .HALF(HALF)
) u_pa_tile_dir_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (frame.flush),
    .do_alloc      (do_alloc),
    .do_hit        (do_hit),
    .w_replay      (w_replay),
    .is_debug      (is_debug),
    .w_set         (w_set),
    .victim        (victim),
    .hit_way       (hit_way),
    .is_demand     (is_demand),
    .w_seq         (w_req.seq),
    .pin_here      (pin_here),
    .pin_set       (pin_set),
    .pin_way       (pin_way),
    .pin_seq       (writeback_seq),
    .w_tag         (w_tag),
    .retired       (retired),
    .st_state      (u_slots.st_state),
    .st_tag        (u_slots.st_tag),
    .st_pin        (u_slots.st_pin),
    .st_pin_valid  (u_slots.st_pin_valid),
    .st_held       (u_slots.st_held),
    .done_here     (done_here),
    .done_set      (done_set),
    .done_way      (done_way),
    .done_ticket   (fill_done.done_ticket),
    .st_ticket     (u_slots.st_ticket),
    .st_stamp      (u_slots.st_stamp),
    .st_pf_fill    (u_slots.st_pf_fill),
    .st_pref       (u_slots.st_pref),
    .st_newest     (u_slots.st_newest),
    .s_load        (s_load),
    .r_set         (r_set),
    .r_way         (r_way),
    .r_newest      (r_newest),
    .w_valid       (w_valid),
    .last_set_alloc(u_write.same_set && u_write.last_alloc),
    .merge         (merge),
    .drop          (drop_valid),
    .drop_tx       (drop_tx),
    .drop_ty       (drop_ty),
    .drop_seq      (drop_seq)
);

bind pa_tile_lookup pa_tile_lookup_chk #(
    .REF_W  (RefW),
    .REF_MAX(WaitDepth)
) u_pa_tile_lookup_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .discard   (discard),
    .rtt_valid (rtt_valid),
    .rtt_tx    (rtt_tx),
    .rtt_ty    (rtt_ty),
    .rtt_refs  (rtt_refs),
    .rec_valid (rec_out.valid),
    .rec_ready (rec_out.ready),
    .rec_data  (rec_out.data),
    .quad_valid(quad_in.valid),
    .quad_ready(quad_in.ready)
);

bind pa_sample_queue pa_sample_queue_chk #(
    .COUNT_W(CountW)
) u_pa_sample_queue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .discard  (discard),
    .in_valid (rec_in.valid),
    .in_ready (rec_in.ready),
    .in_data  (rec_in.data),
    .out_valid(rec_out.valid),
    .out_ready(rec_out.ready),
    .out_data (rec_out.data),
    .count    (count)
);

bind pa_sampler pa_sampler_chk u_pa_sampler_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .discard    (discard),
    .issue      (issue),
    .ticket_ok  (ticket_ok),
    .head_valid (head_valid),
    .head       (head),
    .completed  (completed),
    .bank_en    (store.bank_en),
    .fill_busy  (store.fill_busy),
    .block      (store.block),
    .done_valid (fill.done_valid),
    .done_ticket(fill.done_ticket),
    .out_push   (u_merge.out_push),
    .out_room   (u_merge.unused_out_room),
    .pix_valid  (pix_out.valid),
    .pix_ready  (pix_out.ready),
    .pix_data   (pix_out.data)
);

bind pa_tile_store pa_tile_store_chk u_pa_tile_store_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .fill_half(fill_half),
    .rd_en    (rd.bank_en),
    .dbg_go   (dbg_go),
    .dbg_slot (dbg_slot),
    .dbg_req  (dbg.req_valid && dbg.req_ready),
    .dbg_rsp  (dbg.rsp_valid)
);

bind pa_cache pa_cache_chk u_pa_cache_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (frame.flush),
    .abort      (frame.abort),
    .rec_valid  (rec_lookup.valid),
    .rec_ready  (rec_lookup.ready),
    .rec_data   (rec_lookup.data),
    .retired    (retire.retired),
    .alloc      (u_dir.alloc),
    .alloc_set  ({u_dir.g_half[1].u_half.w_set, u_dir.g_half[0].u_half.w_set}),
    .alloc_way  ({u_dir.g_half[1].u_half.victim, u_dir.g_half[0].u_half.victim}),
    .rtt_valid  (u_lookup.rtt_valid),
    .rtt_ready  (u_lookup.rtt_ready),
    .rtt_addr   (u_lookup.rtt_addr),
    .held0      (u_dir.g_half[0].u_half.u_slots.st_held),
    .held1      (u_dir.g_half[1].u_half.u_slots.st_held),
    .state0     (u_dir.g_half[0].u_half.u_slots.st_state),
    .state1     (u_dir.g_half[1].u_half.u_slots.st_state),
    .pref0      (u_dir.g_half[0].u_half.u_slots.st_pref),
    .pref1      (u_dir.g_half[1].u_half.u_slots.st_pref),
    .pref_count (u_dir.u_ctl.pref_count),
    .next_ticket(u_dir.next_ticket),
    .completed  (u_sampler.completed),
    .fill_valid (fill_req.valid),
    .fill_ready (fill_req.ready),
    .fill_data  (fill_req.data)
);
