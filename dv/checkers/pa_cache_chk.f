// ============================================================================
// pa_cache_chk.f : bound checkers and covers of the tile cache
// ============================================================================
dv/checkers/pa_tile_dir_chk.sv
dv/checkers/pa_tile_lookup_chk.sv
dv/checkers/pa_sample_queue_chk.sv
dv/checkers/pa_sampler_chk.sv
dv/checkers/pa_tile_store_chk.sv
dv/checkers/pa_cache_chk.sv
dv/checkers/pa_tile_dir_ctl_chk.sv
dv/checkers/pa_cache_binds.sv
dv/checkers/pa_tile_dir_ctl_binds.sv
dv/checkers/pa_cover_cache.sv
dv/checkers/pa_cover_dir_half.sv
dv/checkers/pa_cover_cache_binds.sv
dv/checkers/pa_sample_prop_chk.sv
dv/checkers/pa_tile_dir_prop_chk.sv
dv/checkers/pa_cache_prop_binds.sv
