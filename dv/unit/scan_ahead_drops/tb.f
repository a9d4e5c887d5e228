rtl/pa_pkg.sv
rtl/pa_frame_if.sv
rtl/pa_mesh_if.sv
rtl/pa_quad_if.sv
rtl/pa_pref_if.sv
rtl/pa_retire_if.sv
-f rtl/pa_lib.f
rtl/pa_mult.sv
rtl/pa_recip_rom.sv
rtl/pa_recip.sv
rtl/pa_scan_box_hom.sv
rtl/pa_scan_box_end.sv
rtl/pa_scan_box_mesh.sv
rtl/pa_scan_box_tile.sv
rtl/pa_scan_filter.sv
rtl/pa_scan_half.sv
rtl/pa_scan_walk.sv
rtl/pa_scan_fifo.sv
rtl/pa_scan_box.sv
rtl/pa_scan_issue.sv
rtl/pa_scan_ahead.sv
dv/checkers/pa_scan_ahead_chk.sv
dv/unit/scan_ahead/tb_scan_binds.sv
dv/unit/scan_ahead/tb_scan_ahead.sv
