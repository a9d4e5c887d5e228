// ============================================================================
// pa_lib_chk.f : bound checkers of the library blocks and reads
// ============================================================================
dv/checkers/pa_fifo_chk.sv
dv/checkers/pa_async_fifo_chk.sv
dv/checkers/pa_sync_pulse_chk.sv
dv/checkers/pa_cross_reset_chk.sv
dv/checkers/pa_gray_sync_chk.sv
dv/checkers/pa_sync_bus_chk.sv
dv/checkers/pa_lib_binds.sv
dv/checkers/pa_sync_binds.sv
dv/checkers/pa_rd_client_chk.sv
dv/checkers/pa_rd_binds.sv
