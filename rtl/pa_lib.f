rtl/pa_sync_bit.sv
rtl/pa_cross_reset.sv
rtl/pa_sync_pulse.sv
rtl/pa_gray_sync.sv
rtl/pa_sync_bus.sv
rtl/pa_ram_pkg.sv
rtl/pa_ram_tiles.sv
rtl/pa_ram_dc.sv
rtl/pa_ram_1r1w.sv
rtl/pa_ram_sp.sv
rtl/pa_async_fifo.sv
rtl/pa_fifo.sv
