rtl/pa_pkg.sv
rtl/pa_frame_if.sv
rtl/pa_layer_if.sv
rtl/pa_rd_if.sv
-f rtl/pa_lib.f
rtl/pa_layer_fetch.sv
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_pixel_chk.f
dv/unit/layer_fetch/tb_layer_fetch.sv
