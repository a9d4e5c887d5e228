dv/checkers/pa_coord_gen_chk.sv
dv/checkers/pa_persp_div_chk.sv
dv/checkers/pa_compositor_chk.sv
dv/checkers/pa_layer_fetch_chk.sv
dv/checkers/pa_pixel_binds.sv
dv/checkers/pa_mesh_fetch_chk.sv
dv/checkers/pa_mesh_binds.sv
