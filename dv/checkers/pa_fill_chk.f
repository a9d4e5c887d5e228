// ============================================================================
// pa_fill_chk.f : bound checkers and covers of the fill path
// ============================================================================
dv/checkers/pa_axi_rd_chk.sv
dv/checkers/pa_fill_ring_chk.sv
dv/checkers/pa_hdr_cache_chk.sv
dv/checkers/pa_decomp_chk.sv
dv/checkers/pa_fill_binds.sv
dv/checkers/pa_cover_fill_path.sv
dv/checkers/pa_cover_decomp.sv
dv/checkers/pa_cover_hdr_cache.sv
dv/checkers/pa_cover_fill_binds.sv
dv/checkers/pa_fill_prop_chk.sv
dv/checkers/pa_fill_prop_binds.sv
