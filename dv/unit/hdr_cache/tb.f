rtl/pa_pkg.sv
rtl/pa_rd_if.sv
rtl/pa_pref_if.sv
rtl/pa_hdr_if.sv
rtl/pa_dbg_if.sv
-f rtl/pa_lib.f
rtl/pa_hdr_cache.sv
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_fill_chk.f
dv/unit/hdr_cache/tb_hdr_cache.sv
