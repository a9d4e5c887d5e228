// ============================================================================
// pa_cache_dbg_flat.sv : flat-port wrapper of the cache debug reads
// ============================================================================

module pa_cache_dbg_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Debug window requests
    // ========================================================================
    input  logic                         dbg_req_valid,
    output logic                         dbg_req_ready,
    input  dbg_target_e                  dbg_req_target,
    input  logic        [DBG_ADDR_W-1:0] dbg_req_addr,
    output logic                         dbg_rsp_valid,
    output logic        [AXI_DATA_W-1:0] dbg_rsp_data,
    output logic                         dbg_rsp_err,

    // ========================================================================
    // Store and directory reads
    // ========================================================================
    output logic                       store_req_valid,
    input  logic                       store_req_ready,
    output logic [UNIT_DBG_ADDR_W-1:0] store_req_addr,
    input  logic                       store_rsp_valid,
    input  logic [     AXI_DATA_W-1:0] store_rsp_data,
    output logic                       dir_req_valid,
    input  logic                       dir_req_ready,
    output logic [UNIT_DBG_ADDR_W-1:0] dir_req_addr,
    input  logic                       dir_rsp_valid,
    input  logic [     AXI_DATA_W-1:0] dir_rsp_data
);

  pa_dbg_if dbg ();
  pa_unit_dbg_if store ();
  pa_unit_dbg_if dir ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign dbg.req_valid   = dbg_req_valid;
  assign dbg.req_target  = dbg_req_target;
  assign dbg.req_addr    = dbg_req_addr;
  assign dbg_req_ready   = dbg.req_ready;
  assign dbg_rsp_valid   = dbg.rsp_valid;
  assign dbg_rsp_data    = dbg.rsp_data;
  assign dbg_rsp_err     = dbg.rsp_err;

  assign store_req_valid = store.req_valid;
  assign store_req_addr  = store.req_addr;
  assign store.req_ready = store_req_ready;
  assign store.rsp_valid = store_rsp_valid;
  assign store.rsp_data  = store_rsp_data;

  assign dir_req_valid   = dir.req_valid;
  assign dir_req_addr    = dir.req_addr;
  assign dir.req_ready   = dir_req_ready;
  assign dir.rsp_valid   = dir_rsp_valid;
  assign dir.rsp_data    = dir_rsp_data;

  // ==========================================================================
  // Cache debug reads
  // ==========================================================================
  pa_cache_dbg u_dbg (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .dbg  (dbg),
      .store(store),
      .dir  (dir)
  );

endmodule
