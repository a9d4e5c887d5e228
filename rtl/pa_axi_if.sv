// ============================================================================
// pa_axi_if.sv : AXI4 read channels of one eye
// ============================================================================

interface pa_axi_if;
  import pa_pkg::*;

  // Read address
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_LEN_W-1:0]  arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic [3:0]            arqos;

  // Read data
  logic                  rvalid;
  logic                  rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_ID_W-1:0]   rid;
  logic [1:0]            rresp;
  logic                  rlast;

  modport mgr(
      output arvalid,
      input  arready,
      output araddr,
      output arid,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      output arqos,
      input  rvalid,
      output rready,
      input  rdata,
      input  rid,
      input  rresp,
      input  rlast
  );

  modport sub(
      input  arvalid,
      output arready,
      input  araddr,
      input  arid,
      input  arlen,
      input  arsize,
      input  arburst,
      input  arlock,
      input  arcache,
      input  arprot,
      input  arqos,
      output rvalid,
      input  rready,
      output rdata,
      output rid,
      output rresp,
      output rlast
  );

  modport mon(
      input arvalid,
      input arready,
      input araddr,
      input arid,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arqos,
      input rvalid,
      input rready,
      input rdata,
      input rid,
      input rresp,
      input rlast
  );
endinterface
