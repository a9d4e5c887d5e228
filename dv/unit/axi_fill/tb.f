rtl/pa_pkg.sv
rtl/pa_axi_if.sv
rtl/pa_rd_if.sv
rtl/pa_dbg_if.sv
rtl/pa_fill_req_if.sv
rtl/pa_fill_done_if.sv
rtl/pa_pref_if.sv
rtl/pa_frame_if.sv
-f rtl/pa_lib.f
-f rtl/pa_fill_path.f
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_fill_chk.f
dv/unit/axi_fill/tb_axi_fill_pkg.sv
dv/unit/axi_fill/tb_rd_client.sv
dv/unit/axi_fill/tb_axi_fill.sv
