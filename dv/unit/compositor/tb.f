rtl/pa_pkg.sv
rtl/pa_frame_if.sv
rtl/pa_mesh_if.sv
rtl/pa_quad_if.sv
rtl/pa_pix_if.sv
rtl/pa_layer_if.sv
rtl/pa_out_if.sv
rtl/pa_rd_if.sv
-f rtl/pa_lib.f
-f rtl/pa_pixel.f
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_pixel_chk.f
dv/unit/compositor/tb_compositor.sv
