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
          pa_dbg_if.regs  cache,
          pa_dbg_if.regs  hdr
);

  localparam logic [RD_TAG_W-1:0] DebugTag = '0;

  // ==========================================================================
  // Requests
  // ==========================================================================
  logic to_mem;
  logic to_cache;
  logic to_hdr;

  assign to_mem = regs.req_target == DBG_MEMORY;
  assign to_cache = (regs.req_target == DBG_TILE_STORE) || (regs.req_target == DBG_DIRECTORY);
  assign to_hdr = regs.req_target == DBG_HDR_CACHE;

  assign mem.req_valid = regs.req_valid && to_mem;
  assign mem.req_addr = {regs.req_addr[AXI_ADDR_W-1:5], 5'b0};
  assign mem.req_len = '0;
  assign mem.req_tag = DebugTag;

  assign cache.req_valid = regs.req_valid && to_cache;
  assign cache.req_target = regs.req_target;
  assign cache.req_addr = regs.req_addr;

  assign hdr.req_valid = regs.req_valid && to_hdr;
  assign hdr.req_target = regs.req_target;
  assign hdr.req_addr = regs.req_addr;

  always_comb begin
    if (to_mem) begin
      regs.req_ready = mem.req_ready;
    end else if (to_cache) begin
      regs.req_ready = cache.req_ready;
    end else begin
      regs.req_ready = hdr.req_ready;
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
      regs.rsp_valid <= mem_done || cache.rsp_valid || hdr.rsp_valid;
      regs.rsp_err   <= (mem_done && mem.rsp_err) || (cache.rsp_valid && cache.rsp_err)
          || (hdr.rsp_valid && hdr.rsp_err);
      if (mem_done) begin
        regs.rsp_data <= mem.rsp_data;
      end else if (cache.rsp_valid) begin
        regs.rsp_data <= cache.rsp_data;
      end else if (hdr.rsp_valid) begin
        regs.rsp_data <= hdr.rsp_data;
      end
    end
  end

endmodule
