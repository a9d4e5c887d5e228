// ============================================================================
// pa_dbg_binds.sv : checker binds for the debug window routing
// ============================================================================

bind pa_dbg_route pa_dbg_route_chk u_pa_dbg_route_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (regs.req_valid),
    .req_ready      (regs.req_ready),
    .req_target     (regs.req_target),
    .req_addr       (regs.req_addr),
    .rsp_valid      (regs.rsp_valid),
    .mem_req_valid  (mem.req_valid),
    .mem_req_ready  (mem.req_ready),
    .mem_done       (mem_done),
    .cache_req_valid(cache.req_valid),
    .cache_req_ready(cache.req_ready),
    .cache_rsp_valid(cache.rsp_valid),
    .hdr_req_valid  (hdr.req_valid),
    .hdr_req_ready  (hdr.req_ready),
    .hdr_rsp_valid  (hdr.rsp_valid)
);
