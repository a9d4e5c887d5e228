// ============================================================================
// pa_dbg_if.sv : debug readback requests of one eye
// ============================================================================

interface pa_dbg_if;
  import pa_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  dbg_target_e           req_target;
  logic [DBG_ADDR_W-1:0] req_addr;

  logic                  rsp_valid;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic                  rsp_err;

  modport regs(
      output req_valid,
      input  req_ready,
      output req_target,
      output req_addr,
      input  rsp_valid,
      input  rsp_data,
      input  rsp_err
  );

  modport eye(
      input  req_valid,
      output req_ready,
      input  req_target,
      input  req_addr,
      output rsp_valid,
      output rsp_data,
      output rsp_err
  );
endinterface
