rtl/pa_pkg.sv
rtl/pa_frame_if.sv
rtl/pa_rd_if.sv
rtl/pa_mesh_if.sv
-f rtl/pa_lib.f
rtl/pa_mesh_buf.sv
rtl/pa_mesh_fetch.sv
-f dv/checkers/pa_lib_chk.f
dv/checkers/pa_mesh_fetch_chk.sv
dv/checkers/pa_mesh_binds.sv
dv/unit/mesh_fetch/tb_mesh_fetch.sv
