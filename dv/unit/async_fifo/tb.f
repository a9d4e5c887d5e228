-f rtl/pa_lib.f
-f dv/checkers/pa_lib_chk.f
dv/unit/async_fifo/tb_async_fifo.sv
