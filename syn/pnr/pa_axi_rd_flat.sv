// ============================================================================
// pa_axi_rd_flat.sv : flat-port wrapper of the AXI read engine for layout
// ============================================================================

module pa_axi_rd_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // AXI read manager
    // ========================================================================
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic [           3:0] axi_arqos,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    // ========================================================================
    // Mesh rows
    // ========================================================================
    input  logic                  mesh_req_valid,
    output logic                  mesh_req_ready,
    input  logic [AXI_ADDR_W-1:0] mesh_req_addr,
    input  logic [ AXI_LEN_W-1:0] mesh_req_len,
    input  logic [  RD_TAG_W-1:0] mesh_req_tag,
    output logic                  mesh_rsp_valid,
    output logic [  RD_TAG_W-1:0] mesh_rsp_tag,
    output logic [AXI_DATA_W-1:0] mesh_rsp_data,
    output logic                  mesh_rsp_last,
    output logic                  mesh_rsp_err,

    // ========================================================================
    // Header sectors
    // ========================================================================
    input  logic                  hdr_req_valid,
    output logic                  hdr_req_ready,
    input  logic [AXI_ADDR_W-1:0] hdr_req_addr,
    input  logic [ AXI_LEN_W-1:0] hdr_req_len,
    input  logic [  RD_TAG_W-1:0] hdr_req_tag,
    output logic                  hdr_rsp_valid,
    output logic [  RD_TAG_W-1:0] hdr_rsp_tag,
    output logic [AXI_DATA_W-1:0] hdr_rsp_data,
    output logic                  hdr_rsp_last,
    output logic                  hdr_rsp_err,

    // ========================================================================
    // Tile data
    // ========================================================================
    input  logic                  tile_req_valid,
    output logic                  tile_req_ready,
    input  logic [AXI_ADDR_W-1:0] tile_req_addr,
    input  logic [ AXI_LEN_W-1:0] tile_req_len,
    input  logic [  RD_TAG_W-1:0] tile_req_tag,
    output logic                  tile_rsp_valid,
    output logic [  RD_TAG_W-1:0] tile_rsp_tag,
    output logic [AXI_DATA_W-1:0] tile_rsp_data,
    output logic                  tile_rsp_last,
    output logic                  tile_rsp_err,

    // ========================================================================
    // Layer rows
    // ========================================================================
    input  logic                  layer_req_valid,
    output logic                  layer_req_ready,
    input  logic [AXI_ADDR_W-1:0] layer_req_addr,
    input  logic [ AXI_LEN_W-1:0] layer_req_len,
    input  logic [  RD_TAG_W-1:0] layer_req_tag,
    output logic                  layer_rsp_valid,
    output logic [  RD_TAG_W-1:0] layer_rsp_tag,
    output logic [AXI_DATA_W-1:0] layer_rsp_data,
    output logic                  layer_rsp_last,
    output logic                  layer_rsp_err,

    // ========================================================================
    // Debug reads
    // ========================================================================
    input  logic                  debug_req_valid,
    output logic                  debug_req_ready,
    input  logic [AXI_ADDR_W-1:0] debug_req_addr,
    input  logic [ AXI_LEN_W-1:0] debug_req_len,
    input  logic [  RD_TAG_W-1:0] debug_req_tag,
    output logic                  debug_rsp_valid,
    output logic [  RD_TAG_W-1:0] debug_rsp_tag,
    output logic [AXI_DATA_W-1:0] debug_rsp_data,
    output logic                  debug_rsp_last,
    output logic                  debug_rsp_err,

    // ========================================================================
    // Status and counters
    // ========================================================================
    output logic busy,
    output logic cnt_tile_read,
    output logic cnt_tile_beat,
    output logic cnt_hdr_read,
    output logic cnt_mesh_beat,
    output logic cnt_layer_beat
);

  pa_axi_if axi ();
  pa_rd_if mesh_rd ();
  pa_rd_if hdr_rd ();
  pa_rd_if tile_rd ();
  pa_rd_if layer_rd ();
  pa_rd_if debug_rd ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign axi_arvalid        = axi.arvalid;
  assign axi_araddr         = axi.araddr;
  assign axi_arid           = axi.arid;
  assign axi_arlen          = axi.arlen;
  assign axi_arsize         = axi.arsize;
  assign axi_arburst        = axi.arburst;
  assign axi_arlock         = axi.arlock;
  assign axi_arcache        = axi.arcache;
  assign axi_arprot         = axi.arprot;
  assign axi_arqos          = axi.arqos;
  assign axi.arready        = axi_arready;
  assign axi.rvalid         = axi_rvalid;
  assign axi.rdata          = axi_rdata;
  assign axi.rid            = axi_rid;
  assign axi.rresp          = axi_rresp;
  assign axi.rlast          = axi_rlast;
  assign axi_rready         = axi.rready;

  assign mesh_rd.req_valid  = mesh_req_valid;
  assign mesh_rd.req_addr   = mesh_req_addr;
  assign mesh_rd.req_len    = mesh_req_len;
  assign mesh_rd.req_tag    = mesh_req_tag;
  assign mesh_req_ready     = mesh_rd.req_ready;
  assign mesh_rsp_valid     = mesh_rd.rsp_valid;
  assign mesh_rsp_tag       = mesh_rd.rsp_tag;
  assign mesh_rsp_data      = mesh_rd.rsp_data;
  assign mesh_rsp_last      = mesh_rd.rsp_last;
  assign mesh_rsp_err       = mesh_rd.rsp_err;

  assign hdr_rd.req_valid   = hdr_req_valid;
  assign hdr_rd.req_addr    = hdr_req_addr;
  assign hdr_rd.req_len     = hdr_req_len;
  assign hdr_rd.req_tag     = hdr_req_tag;
  assign hdr_req_ready      = hdr_rd.req_ready;
  assign hdr_rsp_valid      = hdr_rd.rsp_valid;
  assign hdr_rsp_tag        = hdr_rd.rsp_tag;
  assign hdr_rsp_data       = hdr_rd.rsp_data;
  assign hdr_rsp_last       = hdr_rd.rsp_last;
  assign hdr_rsp_err        = hdr_rd.rsp_err;

  assign tile_rd.req_valid  = tile_req_valid;
  assign tile_rd.req_addr   = tile_req_addr;
  assign tile_rd.req_len    = tile_req_len;
  assign tile_rd.req_tag    = tile_req_tag;
  assign tile_req_ready     = tile_rd.req_ready;
  assign tile_rsp_valid     = tile_rd.rsp_valid;
  assign tile_rsp_tag       = tile_rd.rsp_tag;
  assign tile_rsp_data      = tile_rd.rsp_data;
  assign tile_rsp_last      = tile_rd.rsp_last;
  assign tile_rsp_err       = tile_rd.rsp_err;

  assign layer_rd.req_valid = layer_req_valid;
  assign layer_rd.req_addr  = layer_req_addr;
  assign layer_rd.req_len   = layer_req_len;
  assign layer_rd.req_tag   = layer_req_tag;
  assign layer_req_ready    = layer_rd.req_ready;
  assign layer_rsp_valid    = layer_rd.rsp_valid;
  assign layer_rsp_tag      = layer_rd.rsp_tag;
  assign layer_rsp_data     = layer_rd.rsp_data;
  assign layer_rsp_last     = layer_rd.rsp_last;
  assign layer_rsp_err      = layer_rd.rsp_err;

  assign debug_rd.req_valid = debug_req_valid;
  assign debug_rd.req_addr  = debug_req_addr;
  assign debug_rd.req_len   = debug_req_len;
  assign debug_rd.req_tag   = debug_req_tag;
  assign debug_req_ready    = debug_rd.req_ready;
  assign debug_rsp_valid    = debug_rd.rsp_valid;
  assign debug_rsp_tag      = debug_rd.rsp_tag;
  assign debug_rsp_data     = debug_rd.rsp_data;
  assign debug_rsp_last     = debug_rd.rsp_last;
  assign debug_rsp_err      = debug_rd.rsp_err;

  // ==========================================================================
  // AXI read engine
  // ==========================================================================
  pa_axi_rd u_axi_rd (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .axi           (axi),
      .mesh_rd       (mesh_rd),
      .hdr_rd        (hdr_rd),
      .tile_rd       (tile_rd),
      .layer_rd      (layer_rd),
      .debug_rd      (debug_rd),
      .busy          (busy),
      .cnt_tile_read (cnt_tile_read),
      .cnt_tile_beat (cnt_tile_beat),
      .cnt_hdr_read  (cnt_hdr_read),
      .cnt_mesh_beat (cnt_mesh_beat),
      .cnt_layer_beat(cnt_layer_beat)
  );

endmodule
