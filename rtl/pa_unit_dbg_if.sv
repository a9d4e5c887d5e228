// ============================================================================
// pa_unit_dbg_if.sv : debug read of one cache unit
// ============================================================================

interface pa_unit_dbg_if;
  import pa_pkg::*;
  import pa_cache_pkg::*;

  logic                       req_valid;
  logic                       req_ready;
  logic [UNIT_DBG_ADDR_W-1:0] req_addr;

  logic                       rsp_valid;
  logic [     AXI_DATA_W-1:0] rsp_data;

  modport host(output req_valid, input req_ready, output req_addr, input rsp_valid, input rsp_data);

  modport unit(
      input req_valid,
      output req_ready,
      input req_addr,
      output rsp_valid,
      output rsp_data
  );

  modport mon(input req_valid, input req_ready, input req_addr, input rsp_valid, input rsp_data);
endinterface
