// ============================================================================
// pa_pixel_chk.f : bound checkers and covers of the pixel pipeline
// ============================================================================
dv/checkers/pa_coord_gen_chk.sv
dv/checkers/pa_persp_div_chk.sv
dv/checkers/pa_compositor_chk.sv
dv/checkers/pa_layer_fetch_chk.sv
dv/checkers/pa_pixel_binds.sv
dv/checkers/pa_mesh_fetch_chk.sv
dv/checkers/pa_mesh_binds.sv
dv/checkers/pa_cover_compositor.sv
dv/checkers/pa_cover_coord_gen.sv
dv/checkers/pa_cover_layer_fetch.sv
dv/checkers/pa_cover_pixel_binds.sv
