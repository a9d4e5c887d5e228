// ============================================================================
// pa_hdr_cache_flat.sv : flat-port wrapper of the header cache for layout
// ============================================================================

module pa_hdr_cache_flat
  import pa_pkg::*;
#(
    localparam int unsigned ENTRY_W = $clog2(FILL_RING_ENTRIES)
) (
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and configuration
    // ========================================================================
    input logic                  flush,
    input logic                  abort,
    input logic [AXI_ADDR_W-1:0] eb_base,
    input logic [AXI_ADDR_W-1:0] hdr_base,
    input logic [ SRC_DIM_W-1:0] src_w,

    // ========================================================================
    // Header lookup from the fill ring
    // ========================================================================
    input  logic                lk_valid,
    output logic                lk_ready,
    input  logic [ ENTRY_W-1:0] lk_entry,
    input  logic [TILE_X_W-1:0] lk_tx,
    input  logic [TILE_Y_W-1:0] lk_ty,
    output logic                res_valid,
    output logic [ ENTRY_W-1:0] res_entry,
    output tile_hdr_t           res_hdr,
    output logic                res_err,

    // ========================================================================
    // Header prefetch
    // ========================================================================
    input  logic                pref_valid,
    output logic                pref_ready,
    input  logic [TILE_X_W-1:0] pref_tx,
    input  logic [TILE_Y_W-1:0] pref_ty,

    // ========================================================================
    // Header sector reads
    // ========================================================================
    output logic                  hdr_req_valid,
    input  logic                  hdr_req_ready,
    output logic [AXI_ADDR_W-1:0] hdr_req_addr,
    output logic [ AXI_LEN_W-1:0] hdr_req_len,
    output logic [  RD_TAG_W-1:0] hdr_req_tag,
    input  logic                  hdr_rsp_valid,
    input  logic [  RD_TAG_W-1:0] hdr_rsp_tag,
    input  logic [AXI_DATA_W-1:0] hdr_rsp_data,
    input  logic                  hdr_rsp_last,
    input  logic                  hdr_rsp_err,

    // ========================================================================
    // Tile reads
    // ========================================================================
    output logic                  tile_req_valid,
    input  logic                  tile_req_ready,
    output logic [AXI_ADDR_W-1:0] tile_req_addr,
    output logic [ AXI_LEN_W-1:0] tile_req_len,
    output logic [  RD_TAG_W-1:0] tile_req_tag,
    input  logic                  tile_rsp_valid,
    input  logic [  RD_TAG_W-1:0] tile_rsp_tag,
    input  logic [AXI_DATA_W-1:0] tile_rsp_data,
    input  logic                  tile_rsp_last,
    input  logic                  tile_rsp_err,

    // ========================================================================
    // Debug readback
    // ========================================================================
    input  logic                         dbg_req_valid,
    output logic                         dbg_req_ready,
    input  dbg_target_e                  dbg_req_target,
    input  logic        [DBG_ADDR_W-1:0] dbg_req_addr,
    output logic                         dbg_rsp_valid,
    output logic        [AXI_DATA_W-1:0] dbg_rsp_data,
    output logic                         dbg_rsp_err,

    output logic evt_hdr_err
);

  pa_hdr_if lk ();
  pa_pref_if pref ();
  pa_rd_if hdr_rd ();
  pa_rd_if tile_rd ();
  pa_dbg_if dbg ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign lk.lk_valid         = lk_valid;
  assign lk.lk_entry         = lk_entry;
  assign lk.lk_tx            = lk_tx;
  assign lk.lk_ty            = lk_ty;
  assign lk_ready            = lk.lk_ready;
  assign res_valid           = lk.res_valid;
  assign res_entry           = lk.res_entry;
  assign res_hdr             = lk.res_hdr;
  assign res_err             = lk.res_err;

  assign pref.hdr_valid      = pref_valid;
  assign pref.hdr_tx         = pref_tx;
  assign pref.hdr_ty         = pref_ty;
  assign pref_ready          = pref.hdr_ready;

  assign hdr_req_valid       = hdr_rd.req_valid;
  assign hdr_req_addr        = hdr_rd.req_addr;
  assign hdr_req_len         = hdr_rd.req_len;
  assign hdr_req_tag         = hdr_rd.req_tag;
  assign hdr_rd.req_ready    = hdr_req_ready;
  assign hdr_rd.rsp_valid    = hdr_rsp_valid;
  assign hdr_rd.rsp_tag      = hdr_rsp_tag;
  assign hdr_rd.rsp_data     = hdr_rsp_data;
  assign hdr_rd.rsp_last     = hdr_rsp_last;
  assign hdr_rd.rsp_err      = hdr_rsp_err;

  assign tile_req_valid      = tile_rd.req_valid;
  assign tile_req_addr       = tile_rd.req_addr;
  assign tile_req_len        = tile_rd.req_len;
  assign tile_req_tag        = tile_rd.req_tag;
  assign tile_rd.req_ready   = tile_req_ready;
  assign tile_rd.rsp_valid   = tile_rsp_valid;
  assign tile_rd.rsp_tag     = tile_rsp_tag;
  assign tile_rd.rsp_data    = tile_rsp_data;
  assign tile_rd.rsp_last    = tile_rsp_last;
  assign tile_rd.rsp_err     = tile_rsp_err;

  assign dbg.req_valid       = dbg_req_valid;
  assign dbg.req_target      = dbg_req_target;
  assign dbg.req_addr        = dbg_req_addr;
  assign dbg_req_ready       = dbg.req_ready;
  assign dbg_rsp_valid       = dbg.rsp_valid;
  assign dbg_rsp_data        = dbg.rsp_data;
  assign dbg_rsp_err         = dbg.rsp_err;

  // ==========================================================================
  // Header cache
  // ==========================================================================
  pa_hdr_cache u_hdr_cache (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .flush      (flush),
      .abort      (abort),
      .eb_base    (eb_base),
      .hdr_base   (hdr_base),
      .src_w      (src_w),
      .lk         (lk),
      .pref       (pref),
      .hdr_rd     (hdr_rd),
      .tile_rd    (tile_rd),
      .dbg        (dbg),
      .evt_hdr_err(evt_hdr_err)
  );

endmodule
