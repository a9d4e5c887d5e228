-f rtl/pa_lib.f
-f dv/checkers/pa_lib_chk.f
dv/unit/sync/tb_sync.sv
