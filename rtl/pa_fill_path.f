rtl/pa_hdr_if.sv
rtl/pa_ring_if.sv
rtl/pa_axi_rd.sv
rtl/pa_fill_ring.sv
rtl/pa_hdr_cache.sv
rtl/pa_decomp_ctrl.sv
rtl/pa_decomp_bufs.sv
rtl/pa_decomp_row.sv
rtl/pa_decomp_pixel.sv
rtl/pa_decomp_tile.sv
rtl/pa_decomp.sv
rtl/pa_fill_path.sv
