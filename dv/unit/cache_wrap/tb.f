-f rtl/pa_lib.f
rtl/pa_pkg.sv
rtl/pa_quad_if.sv
rtl/pa_pix_if.sv
rtl/pa_fill_req_if.sv
rtl/pa_fill_done_if.sv
rtl/pa_pref_if.sv
rtl/pa_frame_if.sv
rtl/pa_dbg_if.sv
-f rtl/pa_cache.f
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_cache_chk.f
+incdir+dv/unit/cache
dv/unit/cache/tb_cache.sv
