rtl/pa_mult.sv
rtl/pa_recip_rom.sv
rtl/pa_recip.sv
rtl/pa_persp_div.sv
rtl/pa_nsplit.sv
rtl/pa_hom_eval.sv
rtl/pa_mesh_walk.sv
rtl/pa_mesh_lane.sv
rtl/pa_coord_gen.sv
rtl/pa_compositor.sv
rtl/pa_mesh_buf.sv
rtl/pa_mesh_fetch.sv
