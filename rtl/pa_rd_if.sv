// ============================================================================
// pa_rd_if.sv : read client port of the AXI read engine
// ============================================================================

// A client owns its tags. A tile, header, mesh or debug tag is reused only
// after the last beat of the read that used it has been delivered. A layer
// tag carries up to 16 reads at once, and their beats arrive in the order
// in which the reads were requested. Beats arrive without backpressure,
// because every read has its buffer space reserved before it is requested.
interface pa_rd_if;
  import pa_pkg::*;

  // Request
  logic                  req_valid;
  logic                  req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [AXI_LEN_W-1:0]  req_len;
  logic [RD_TAG_W-1:0]   req_tag;

  // Response beats
  logic                  rsp_valid;
  logic [RD_TAG_W-1:0]   rsp_tag;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic                  rsp_last;
  logic                  rsp_err;

  modport client(
      output req_valid,
      input  req_ready,
      output req_addr,
      output req_len,
      output req_tag,
      input  rsp_valid,
      input  rsp_tag,
      input  rsp_data,
      input  rsp_last,
      input  rsp_err
  );

  modport engine(
      input  req_valid,
      output req_ready,
      input  req_addr,
      input  req_len,
      input  req_tag,
      output rsp_valid,
      output rsp_tag,
      output rsp_data,
      output rsp_last,
      output rsp_err
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_len,
      input req_tag,
      input rsp_valid,
      input rsp_tag,
      input rsp_data,
      input rsp_last,
      input rsp_err
  );
endinterface
