// ============================================================================
// pa_dbg_route.sv : debug window routing within one eye
// ============================================================================

module pa_dbg_route
  import pa_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          pa_dbg_if.eye   regs,
          pa_rd_if.client mem,
          pa_dbg_if.regs  cache
);

  localparam logic [RD_TAG_W-1:0] DebugTag = '0;

  // ==========================================================================
  // Requests
  // ==========================================================================
  logic to_mem;
  logic to_cache;
  logic to_none;
  logic unsupported;

  assign to_mem = regs.req_target == DBG_MEMORY;
  assign to_cache = (regs.req_target == DBG_TILE_STORE) || (regs.req_target == DBG_DIRECTORY);
  assign to_none = !to_mem && !to_cache;

  assign mem.req_valid = regs.req_valid && to_mem;
  assign mem.req_addr = {regs.req_addr[AXI_ADDR_W-1:5], 5'b0};
  assign mem.req_len = '0;
  assign mem.req_tag = DebugTag;

  assign cache.req_valid = regs.req_valid && to_cache;
  assign cache.req_target = regs.req_target;
  assign cache.req_addr = regs.req_addr;

  assign regs.req_ready = to_mem ? mem.req_ready : (to_cache ? cache.req_ready : 1'b1);

  // The header cache has no readback port yet, so its reads end with ERR.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsupported <= 1'b0;
    end else begin
      unsupported <= regs.req_valid && to_none;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  // The register file keeps one request in flight, so responses never meet.
  logic mem_done;

  assign mem_done = mem.rsp_valid && mem.rsp_last && (mem.rsp_tag == DebugTag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_err   <= 1'b0;
      regs.rsp_data  <= '0;
    end else begin
      regs.rsp_valid <= mem_done || cache.rsp_valid || unsupported;
      regs.rsp_err   <= (mem_done && mem.rsp_err) || (cache.rsp_valid && cache.rsp_err) ||
                        unsupported;
      if (mem_done) begin
        regs.rsp_data <= mem.rsp_data;
      end else if (cache.rsp_valid) begin
        regs.rsp_data <= cache.rsp_data;
      end else if (unsupported) begin
        regs.rsp_data <= '0;
      end
    end
  end

endmodule
