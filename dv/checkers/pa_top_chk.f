// ============================================================================
// pa_top_chk.f : bound checkers and covers of the whole engine
// ============================================================================
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_fill_chk.f
-f dv/checkers/pa_cache_chk.f
-f dv/checkers/pa_pixel_chk.f
-f dv/checkers/pa_ctrl_chk.f
dv/checkers/pa_scan_ahead_chk.sv
dv/checkers/pa_scan_binds.sv
dv/checkers/pa_dbg_route_chk.sv
dv/checkers/pa_dbg_binds.sv
dv/checkers/pa_cover_top.sv
dv/checkers/pa_cover_eye.sv
dv/checkers/pa_cover_top_binds.sv
