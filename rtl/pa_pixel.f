rtl/pa_mult.sv
rtl/pa_recip_rom.sv
rtl/pa_recip.sv
rtl/pa_persp_div.sv
rtl/pa_nsplit.sv
rtl/pa_hom_axis.sv
rtl/pa_hom_w.sv
rtl/pa_hom_eval.sv
rtl/pa_mesh_walk_seq.sv
rtl/pa_mesh_blend.sv
rtl/pa_mesh_records.sv
rtl/pa_mesh_walk.sv
rtl/pa_mesh_lane_step.sv
rtl/pa_mesh_lane_pixel.sv
rtl/pa_mesh_lane.sv
rtl/pa_coord_ctl.sv
rtl/pa_coord_delay.sv
rtl/pa_coord_sum.sv
rtl/pa_coord_out.sv
rtl/pa_coord_gen.sv
rtl/pa_compositor_ctrl.sv
rtl/pa_compositor_pixel.sv
rtl/pa_compositor.sv
rtl/pa_mesh_buf.sv
rtl/pa_mesh_fetch.sv
