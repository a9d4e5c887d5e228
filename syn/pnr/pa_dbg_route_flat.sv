// ============================================================================
// pa_dbg_route_flat.sv : flat-port wrapper of the debug window for layout
// ============================================================================

module pa_dbg_route_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Register file requests
    // ========================================================================
    input  logic                         dbg_req_valid,
    output logic                         dbg_req_ready,
    input  dbg_target_e                  dbg_req_target,
    input  logic        [DBG_ADDR_W-1:0] dbg_req_addr,
    output logic                         dbg_rsp_valid,
    output logic        [AXI_DATA_W-1:0] dbg_rsp_data,
    output logic                         dbg_rsp_err,

    // ========================================================================
    // Memory reads
    // ========================================================================
    output logic                  mem_req_valid,
    input  logic                  mem_req_ready,
    output logic [AXI_ADDR_W-1:0] mem_req_addr,
    output logic [ AXI_LEN_W-1:0] mem_req_len,
    output logic [  RD_TAG_W-1:0] mem_req_tag,
    input  logic                  mem_rsp_valid,
    input  logic [  RD_TAG_W-1:0] mem_rsp_tag,
    input  logic [AXI_DATA_W-1:0] mem_rsp_data,
    input  logic                  mem_rsp_last,
    input  logic                  mem_rsp_err,

    // ========================================================================
    // Cache and header cache reads
    // ========================================================================
    output logic                         cache_req_valid,
    input  logic                         cache_req_ready,
    output dbg_target_e                  cache_req_target,
    output logic        [DBG_ADDR_W-1:0] cache_req_addr,
    input  logic                         cache_rsp_valid,
    input  logic        [AXI_DATA_W-1:0] cache_rsp_data,
    input  logic                         cache_rsp_err,
    output logic                         hdr_req_valid,
    input  logic                         hdr_req_ready,
    output dbg_target_e                  hdr_req_target,
    output logic        [DBG_ADDR_W-1:0] hdr_req_addr,
    input  logic                         hdr_rsp_valid,
    input  logic        [AXI_DATA_W-1:0] hdr_rsp_data,
    input  logic                         hdr_rsp_err
);

  pa_dbg_if regs ();
  pa_rd_if mem ();
  pa_dbg_if cache ();
  pa_dbg_if hdr ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign regs.req_valid   = dbg_req_valid;
  assign regs.req_target  = dbg_req_target;
  assign regs.req_addr    = dbg_req_addr;
  assign dbg_req_ready    = regs.req_ready;
  assign dbg_rsp_valid    = regs.rsp_valid;
  assign dbg_rsp_data     = regs.rsp_data;
  assign dbg_rsp_err      = regs.rsp_err;

  assign mem_req_valid    = mem.req_valid;
  assign mem_req_addr     = mem.req_addr;
  assign mem_req_len      = mem.req_len;
  assign mem_req_tag      = mem.req_tag;
  assign mem.req_ready    = mem_req_ready;
  assign mem.rsp_valid    = mem_rsp_valid;
  assign mem.rsp_tag      = mem_rsp_tag;
  assign mem.rsp_data     = mem_rsp_data;
  assign mem.rsp_last     = mem_rsp_last;
  assign mem.rsp_err      = mem_rsp_err;

  assign cache_req_valid  = cache.req_valid;
  assign cache_req_target = cache.req_target;
  assign cache_req_addr   = cache.req_addr;
  assign cache.req_ready  = cache_req_ready;
  assign cache.rsp_valid  = cache_rsp_valid;
  assign cache.rsp_data   = cache_rsp_data;
  assign cache.rsp_err    = cache_rsp_err;

  assign hdr_req_valid    = hdr.req_valid;
  assign hdr_req_target   = hdr.req_target;
  assign hdr_req_addr     = hdr.req_addr;
  assign hdr.req_ready    = hdr_req_ready;
  assign hdr.rsp_valid    = hdr_rsp_valid;
  assign hdr.rsp_data     = hdr_rsp_data;
  assign hdr.rsp_err      = hdr_rsp_err;

  // ==========================================================================
  // Debug window
  // ==========================================================================
  pa_dbg_route u_dbg_route (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .regs (regs),
      .mem  (mem),
      .cache(cache),
      .hdr  (hdr)
  );

endmodule
