// ============================================================================
// pa_ctrl_chk.f : bound checkers and covers of control and output
// ============================================================================
dv/checkers/pa_regs_chk.sv
dv/checkers/pa_regs_eye_chk.sv
dv/checkers/pa_frame_ctrl_chk.sv
dv/checkers/pa_disp_timing_chk.sv
dv/checkers/pa_out_fifo_chk.sv
dv/checkers/pa_out_fifo_count_chk.sv
dv/checkers/pa_disp_cfg_chk.sv
dv/checkers/pa_top_binds.sv
dv/checkers/pa_out_fifo_binds.sv
dv/checkers/pa_disp_binds.sv
dv/checkers/pa_cover_regs_eye.sv
dv/checkers/pa_cover_out_fifo.sv
dv/checkers/pa_cover_ctrl_binds.sv
dv/checkers/pa_out_fifo_prop_chk.sv
dv/checkers/pa_ctrl_prop_binds.sv
