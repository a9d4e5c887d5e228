// ============================================================================
// pa_top_binds.sv : checker binds for the control units
// ============================================================================

bind pa_regs pa_regs_chk u_pa_regs_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (apb.psel),
    .penable(apb.penable),
    .pwrite (apb.pwrite),
    .paddr  (apb.paddr),
    .pready (apb.pready),
    .pslverr(apb.pslverr),
    .write  (write),
    .mapped (mapped)
);

bind pa_regs_eye pa_regs_eye_chk u_pa_regs_eye_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_start    (frame_start),
    .slice_latch    (slice_latch),
    .eye_frame_start(cfg.frame_start),
    .eye_slice_latch(cfg.slice_latch),
    .commit         (commit),
    .commit_set     (commit_set),
    .swap           (swap),
    .pose_commit    (pose_commit),
    .irq_status     (irq_status),
    .irq_enable     (irq_enable),
    .irq_events     (irq_events),
    .irq            (irq),
    .latched_valid  (latched_valid),
    .dbg_req        (dbg_req),
    .dbg_req_ready  (dbg.req_ready),
    .dbg_busy       (dbg_busy),
    .dbg_req_addr   (dbg_req_addr),
    .dbg_rsp_valid  (dbg.rsp_valid)
);

bind pa_frame_ctrl pa_frame_ctrl_chk u_pa_frame_ctrl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (frame.flush),
    .run           (frame.run),
    .abort         (frame.abort),
    .rd_busy       (frame.rd_busy),
    .start         (start),
    .stop          (stop),
    .in_frame      (in_frame),
    .slices_latched(frame.slices_latched)
);

bind pa_disp_timing pa_disp_timing_chk u_pa_disp_timing_chk (
    .clk_disp    (clk_disp),
    .rst_disp_n  (rst_disp_n),
    .running     (disp.running),
    .frame_start (disp.frame_start),
    .frame_num   (disp.frame_num),
    .active      (disp.active),
    .sof         (disp.sof),
    .sol         (disp.sol),
    .eol         (disp.eol),
    .event_valid (event_valid),
    .event_wready(event_wready),
    .event_active(event_active)
);

bind pa_out_fifo pa_out_fifo_chk u_pa_out_fifo_chk (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .in_valid    (in.valid),
    .in_ready    (in.ready),
    .in_data     (in.data),
    .abort       (frame.abort),
    .wvalid      (wvalid),
    .wready      (wready),
    .line_done   (line_done),
    .clk_disp    (clk_disp),
    .rst_disp_n  (rst_disp_n),
    .idle        (idle),
    .streaming   (streaming),
    .failed      (failed),
    .take_head   (take_head),
    .head_current(head_current),
    .substitute  (substitute),
    .stream_valid(stream.valid),
    .stream_sof  (stream.sof),
    .stream_sol  (stream.sol),
    .stream_eol  (stream.eol)
);
