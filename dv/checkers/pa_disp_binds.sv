// ============================================================================
// pa_disp_binds.sv : checker binds for the display timing geometry
// ============================================================================

bind pa_disp_timing pa_disp_cfg_chk u_pa_disp_cfg_chk (
    .clk_disp    (clk_disp),
    .rst_disp_n  (rst_disp_n),
    .running     (running),
    .active_lines(active_lines),
    .blank_lines (blank_lines),
    .last_clock  (last_clock),
    .last_line   (last_line),
    .last_active (last_active),
    .latch_clock (latch_clock),
    .latch_back  (latch_back)
);
