// ============================================================================
// pa_out_fifo_binds.sv : checker binds for the output FIFO count crossing
// ============================================================================

bind pa_out_fifo pa_out_fifo_count_chk #(
    .COUNT_W(SubCountW)
) u_pa_out_fifo_count_chk (
    .clk_core        (clk_core),
    .rst_core_n      (rst_core_n),
    .side_core_active(side_core_active),
    .sub_seen        (sub_seen),
    .sub_synced      (sub_synced),
    .cnt_substituted (cnt_substituted)
);
