// ============================================================================
// pa_cover_cache_binds.sv : cover binds for the tile cache
// ============================================================================

// Full and drained states of a pa_fifo instance
`define PA_COVER_FULL(f) (f.rst_n && !f.flush && !f.in_ready)
`define PA_COVER_DRAIN(f) \
    (f.out_valid && f.out_ready && (f.count == 1) && !(f.in_valid && f.in_ready))

bind pa_cache pa_cover_cache u_pa_cover_cache (
    .clk          (clk),
    .rst_n        (rst_n),
    .quad_take    (quad_in.valid && quad_in.ready),
    .quad         (quad_in.data),
    .border_mode  (cfg.border_mode),
    .src_w        (cfg.src_w),
    .src_h        (cfg.src_h),
    .rec_take     (rec_lookup.valid && rec_lookup.ready),
    .rec          (rec_lookup.data),
    .wait_full    (`PA_COVER_FULL(u_lookup.u_gather.u_wait)),
    .wait_drain   (`PA_COVER_DRAIN(u_lookup.u_gather.u_wait)),
    .part_full    ({`PA_COVER_FULL(u_lookup.u_sched.g_part[1].u_part),
                    `PA_COVER_FULL(u_lookup.u_sched.g_part[0].u_part)}),
    .part_drain   ({`PA_COVER_DRAIN(u_lookup.u_sched.g_part[1].u_part),
                    `PA_COVER_DRAIN(u_lookup.u_sched.g_part[0].u_part)}),
    .result_full  ({`PA_COVER_FULL(u_lookup.u_sched.g_part[1].u_result),
                    `PA_COVER_FULL(u_lookup.u_sched.g_part[0].u_result)}),
    .result_drain ({`PA_COVER_DRAIN(u_lookup.u_sched.g_part[1].u_result),
                    `PA_COVER_DRAIN(u_lookup.u_sched.g_part[0].u_result)}),
    .fill_full    ({`PA_COVER_FULL(u_dir.u_fill.g_fill[1].u_fill),
                    `PA_COVER_FULL(u_dir.u_fill.g_fill[0].u_fill)}),
    .fill_drain   ({`PA_COVER_DRAIN(u_dir.u_fill.g_fill[1].u_fill),
                    `PA_COVER_DRAIN(u_dir.u_fill.g_fill[0].u_fill)}),
    .queue_full   (`PA_COVER_FULL(u_queue.u_fifo)),
    .queue_drain  (`PA_COVER_DRAIN(u_queue.u_fifo)),
    .sampler_full (`PA_COVER_FULL(u_sampler.u_merge.u_out)),
    .sampler_drain(`PA_COVER_DRAIN(u_sampler.u_merge.u_out))
);

bind pa_tile_dir_half pa_cover_dir_half u_pa_cover_dir_half (
    .clk        (clk),
    .rst_n      (rst_n),
    .is_demand  (is_demand),
    .do_hit     (do_hit),
    .hit_pending(hit_pending),
    .merge      (merge),
    .replay     (w_replay),
    .hold       (r_hold)
);

`undef PA_COVER_FULL
`undef PA_COVER_DRAIN
