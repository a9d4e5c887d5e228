// ============================================================================
// pa_ctrl_prop_binds.sv : property checker binds for the output FIFO
// ============================================================================

bind pa_out_fifo pa_out_fifo_prop_chk #(
    .DEPTH(DEPTH)
) u_pa_out_fifo_prop_chk (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .push      (u_fifo.push),
    .waddr     (u_fifo.wptr[$clog2(DEPTH)-1:0]),
    .wframe    (wdata.frame),
    .clk_disp  (clk_disp),
    .rst_disp_n(rst_disp_n),
    .frame_num (disp.frame_num),
    .ram_read  (u_fifo.ram_read),
    .raddr     (u_fifo.rptr[$clog2(DEPTH)-1:0]),
    .take_head (take_head)
);
