rtl/pa_pkg.sv
rtl/pa_apb_if.sv
rtl/pa_axi_if.sv
rtl/pa_cfg_if.sv
rtl/pa_cnt_if.sv
rtl/pa_dbg_if.sv
rtl/pa_disp_if.sv
rtl/pa_fill_done_if.sv
rtl/pa_fill_req_if.sv
rtl/pa_frame_if.sv
rtl/pa_layer_if.sv
rtl/pa_mesh_if.sv
rtl/pa_out_if.sv
rtl/pa_pix_if.sv
rtl/pa_pref_if.sv
rtl/pa_quad_if.sv
rtl/pa_rd_if.sv
rtl/pa_stream_if.sv
-f rtl/pa_lib.f
-f rtl/pa_fill_path.f
-f rtl/pa_cache.f
-f rtl/pa_pixel.f
rtl/pa_counters.sv
rtl/pa_dbg_route.sv
rtl/pa_frame_ctrl.sv
rtl/pa_out_fifo.sv
rtl/pa_disp_timing.sv
rtl/pa_regs_eye.sv
rtl/pa_regs.sv
rtl/pa_layer_fetch.sv
rtl/pa_scan_box_hom.sv
rtl/pa_scan_box_end.sv
rtl/pa_scan_box_mesh.sv
rtl/pa_scan_box_tile.sv
rtl/pa_scan_box.sv
rtl/pa_scan_filter.sv
rtl/pa_scan_half.sv
rtl/pa_scan_issue.sv
rtl/pa_scan_walk.sv
rtl/pa_scan_fifo.sv
rtl/pa_scan_ahead.sv
rtl/pa_eye.sv
rtl/pa_lsr_top.sv
