rtl/pa_pkg.sv
rtl/pa_apb_if.sv
rtl/pa_cfg_if.sv
rtl/pa_cnt_if.sv
rtl/pa_dbg_if.sv
rtl/pa_disp_if.sv
rtl/pa_frame_if.sv
rtl/pa_out_if.sv
rtl/pa_stream_if.sv
-f rtl/pa_lib.f
rtl/pa_counters.sv
rtl/pa_regs_eye.sv
rtl/pa_regs.sv
rtl/pa_disp_timing.sv
rtl/pa_frame_ctrl.sv
rtl/pa_out_fifo.sv
-f dv/checkers/pa_lib_chk.f
-f dv/checkers/pa_ctrl_chk.f
dv/unit/regs/tb_regs.sv
