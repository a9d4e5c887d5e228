// ============================================================================
// pa_cache_binds.sv : checker binds for the tile cache units
// ============================================================================

bind pa_tile_dir pa_tile_dir_chk #(
    .HALF(0)
) u_half0_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (frame.flush),
    .do_alloc      (g_half[0].do_alloc),
    .do_hit        (g_half[0].do_hit),
    .w_replay      (g_half[0].w_replay),
    .is_debug      (g_half[0].is_debug),
    .w_set         (g_half[0].w_set),
    .victim        (g_half[0].victim),
    .hit_way       (g_half[0].hit_way),
    .is_demand     (g_half[0].is_demand),
    .w_seq         (g_half[0].w_req.seq),
    .pin_here      (g_half[0].pin_here),
    .pin_set       (g_half[0].pin_set),
    .pin_way       (g_half[0].pin_way),
    .pin_seq       (dir.pin_seq[0]),
    .w_tag         (g_half[0].w_tag),
    .retired       (retire.retired),
    .st_state      (g_half[0].st_state),
    .st_tag        (g_half[0].st_tag),
    .st_pin        (g_half[0].st_pin),
    .st_pin_valid  (g_half[0].st_pin_valid),
    .st_held       (g_half[0].st_held),
    .done_here     (g_half[0].done_here),
    .done_set      (g_half[0].done_set),
    .done_way      (g_half[0].done_way),
    .done_ticket   (fill_done.done_ticket),
    .st_ticket     (g_half[0].st_ticket),
    .st_stamp      (g_half[0].st_stamp),
    .st_pf_fill    (g_half[0].st_pf_fill),
    .st_pref       (g_half[0].st_pref),
    .st_newest     (g_half[0].st_newest),
    .s_load        (g_half[0].s_load),
    .r_set         (g_half[0].r_set),
    .r_way         (g_half[0].r_way),
    .r_newest      (g_half[0].r_newest),
    .w_valid       (g_half[0].w_valid),
    .last_set_alloc(g_half[0].same_set && g_half[0].last_alloc),
    .merge         (g_half[0].merge)
);

bind pa_tile_dir pa_tile_dir_chk #(
    .HALF(1)
) u_half1_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (frame.flush),
    .do_alloc      (g_half[1].do_alloc),
    .do_hit        (g_half[1].do_hit),
    .w_replay      (g_half[1].w_replay),
    .is_debug      (g_half[1].is_debug),
    .w_set         (g_half[1].w_set),
    .victim        (g_half[1].victim),
    .hit_way       (g_half[1].hit_way),
    .is_demand     (g_half[1].is_demand),
    .w_seq         (g_half[1].w_req.seq),
    .pin_here      (g_half[1].pin_here),
    .pin_set       (g_half[1].pin_set),
    .pin_way       (g_half[1].pin_way),
    .pin_seq       (dir.pin_seq[1]),
    .w_tag         (g_half[1].w_tag),
    .retired       (retire.retired),
    .st_state      (g_half[1].st_state),
    .st_tag        (g_half[1].st_tag),
    .st_pin        (g_half[1].st_pin),
    .st_pin_valid  (g_half[1].st_pin_valid),
    .st_held       (g_half[1].st_held),
    .done_here     (g_half[1].done_here),
    .done_set      (g_half[1].done_set),
    .done_way      (g_half[1].done_way),
    .done_ticket   (fill_done.done_ticket),
    .st_ticket     (g_half[1].st_ticket),
    .st_stamp      (g_half[1].st_stamp),
    .st_pf_fill    (g_half[1].st_pf_fill),
    .st_pref       (g_half[1].st_pref),
    .st_newest     (g_half[1].st_newest),
    .s_load        (g_half[1].s_load),
    .r_set         (g_half[1].r_set),
    .r_way         (g_half[1].r_way),
    .r_newest      (g_half[1].r_newest),
    .w_valid       (g_half[1].w_valid),
    .last_set_alloc(g_half[1].same_set && g_half[1].last_alloc),
    .merge         (g_half[1].merge)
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
    .out_push   (out_push),
    .out_room   (unused_out_room),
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
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (frame.flush),
    .abort           (frame.abort),
    .rec_valid       (rec_lookup.valid),
    .rec_ready       (rec_lookup.ready),
    .rec_data        (rec_lookup.data),
    .retired         (retire.retired),
    .alloc           ({u_dir.g_half[1].do_alloc, u_dir.g_half[0].do_alloc}),
    .alloc_set       ({u_dir.g_half[1].w_set, u_dir.g_half[0].w_set}),
    .alloc_way       ({u_dir.g_half[1].victim, u_dir.g_half[0].victim}),
    .rtt_valid       (u_lookup.rtt_valid),
    .rtt_ready       (u_lookup.rtt_ready),
    .rtt_addr        (u_lookup.rtt_addr),
    .held0           (u_dir.g_half[0].st_held),
    .held1           (u_dir.g_half[1].st_held),
    .state0          (u_dir.g_half[0].st_state),
    .state1          (u_dir.g_half[1].st_state),
    .pref0           (u_dir.g_half[0].st_pref),
    .pref1           (u_dir.g_half[1].st_pref),
    .pref_count      (u_dir.pref_count),
    .next_ticket     (u_dir.next_ticket),
    .completed       (u_sampler.completed),
    .head_valid      (u_sampler.head_valid),
    .head            (u_sampler.head),
    .pop_valid       (rec_sampler.valid),
    .pop_ready       (rec_sampler.ready),
    .new_ticket_valid(u_dir.fill_push),
    .new_ticket      (u_dir.fill_push_data),
    .fill_valid      (fill_req.valid),
    .fill_ready      (fill_req.ready),
    .fill_data       (fill_req.data)
);
