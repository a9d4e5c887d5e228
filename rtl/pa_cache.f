rtl/pa_cache_pkg.sv
rtl/pa_rec_if.sv
rtl/pa_pass_if.sv
rtl/pa_dir_if.sv
rtl/pa_store_rd_if.sv
rtl/pa_retire_if.sv
rtl/pa_unit_dbg_if.sv
rtl/pa_tile_window.sv
rtl/pa_tile_match.sv
rtl/pa_tile_rtt.sv
rtl/pa_tile_sched.sv
rtl/pa_tile_gather.sv
rtl/pa_tile_record.sv
rtl/pa_tile_lookup.sv
rtl/pa_tile_dir_pkg.sv
rtl/pa_tile_dir_set.sv
rtl/pa_tile_dir_way.sv
rtl/pa_tile_dir_slots.sv
rtl/pa_tile_dir_queue.sv
rtl/pa_tile_dir_read.sv
rtl/pa_tile_dir_write.sv
rtl/pa_tile_dir_half.sv
rtl/pa_tile_dir_fill.sv
rtl/pa_tile_dir_ctl.sv
rtl/pa_tile_dir.sv
rtl/pa_sample_queue.sv
rtl/pa_tile_store.sv
rtl/pa_bilinear.sv
rtl/pa_sample_issue.sv
rtl/pa_sample_window.sv
rtl/pa_sample_taps.sv
rtl/pa_sample_merge.sv
rtl/pa_sampler.sv
rtl/pa_cache_dbg.sv
rtl/pa_cache.sv
