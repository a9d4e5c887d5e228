// ============================================================================
// pa_cover_ctrl_binds.sv : cover binds for the control units
// ============================================================================

bind pa_regs_eye pa_cover_regs_eye u_pa_cover_regs_eye (
    .clk        (clk),
    .rst_n      (rst_n),
    .commit_set (commit_set),
    .frame_start(frame_start),
    .pose_commit(pose_commit),
    .slice_latch(slice_latch)
);

bind pa_out_fifo pa_cover_out_fifo u_pa_cover_out_fifo (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .clk_disp  (clk_disp),
    .rst_disp_n(rst_disp_n),
    .w_active  (w_active),
    .wready    (wready),
    .rvalid    (rvalid),
    .rready    (rready),
    .underflow (underflow)
);
