// ============================================================================
// pa_lib_binds.sv : checker binds for the library wrappers
// ============================================================================

bind pa_fifo pa_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_pa_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind pa_async_fifo pa_async_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_pa_async_fifo_chk (
    .wclk     (wclk),
    .wrst_n   (wrst_n),
    .wvalid   (wvalid),
    .wready   (wready),
    .wdata    (wdata),
    .wcount   (wcount),
    .w_active (w_active),
    .wptr     (wptr),
    .wptr_gray(u_wptr_sync.gray),
    .rptr_seen(rptr_seen),
    .rclk     (rclk),
    .rrst_n   (rrst_n),
    .rvalid   (rvalid),
    .rready   (rready),
    .rdata    (rdata),
    .r_active (r_active),
    .rptr     (rptr),
    .rptr_gray(u_rptr_sync.gray),
    .wptr_seen(wptr_seen),
    .ram_read (ram_read),
    .empty    (empty)
);

bind pa_sync_pulse pa_sync_pulse_chk u_pa_sync_pulse_chk (
    .src_clk     (src_clk),
    .src_rst_n   (src_rst_n),
    .src_pulse   (src_pulse),
    .src_busy    (src_busy),
    .src_active  (src_active),
    .src_toggle  (src_toggle),
    .src_returned(src_returned),
    .dst_clk     (dst_clk),
    .dst_rst_n   (dst_rst_n),
    .dst_pulse   (dst_pulse),
    .dst_active  (dst_active),
    .dst_toggle  (dst_toggle),
    .dst_seen    (dst_seen)
);
