rtl/pa_pkg.sv
rtl/pa_fill_done_if.sv
rtl/pa_ring_if.sv
-f rtl/pa_lib.f
rtl/pa_decomp_ctrl.sv
rtl/pa_decomp_bufs.sv
rtl/pa_decomp_row.sv
rtl/pa_decomp_pixel.sv
rtl/pa_decomp_tile.sv
rtl/pa_decomp.sv
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_fill_chk.f
dv/unit/decomp/tb_decomp.sv
