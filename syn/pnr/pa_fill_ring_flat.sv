// ============================================================================
// pa_fill_ring_flat.sv : flat-port wrapper of the fill ring for layout
// ============================================================================

module pa_fill_ring_flat
  import pa_pkg::*;
#(
    localparam int unsigned ENTRY_W    = $clog2(FILL_RING_ENTRIES),
    localparam int unsigned BEAT_IDX_W = $clog2(SECTORS_PER_TILE)
) (
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and fill requests
    // ========================================================================
    input  logic      flush,
    input  logic      abort,
    input  logic      fill_valid,
    output logic      fill_ready,
    input  fill_req_t fill_data,

    // ========================================================================
    // Header lookup
    // ========================================================================
    output logic                lk_valid,
    input  logic                lk_ready,
    output logic [ ENTRY_W-1:0] lk_entry,
    output logic [TILE_X_W-1:0] lk_tx,
    output logic [TILE_Y_W-1:0] lk_ty,
    input  logic                res_valid,
    input  logic [ ENTRY_W-1:0] res_entry,
    input  tile_hdr_t           res_hdr,
    input  logic                res_err,

    // ========================================================================
    // Tile read channel, observed
    // ========================================================================
    input logic                  tile_req_valid,
    input logic                  tile_req_ready,
    input logic [AXI_ADDR_W-1:0] tile_req_addr,
    input logic [ AXI_LEN_W-1:0] tile_req_len,
    input logic [  RD_TAG_W-1:0] tile_req_tag,
    input logic                  tile_rsp_valid,
    input logic [  RD_TAG_W-1:0] tile_rsp_tag,
    input logic [AXI_DATA_W-1:0] tile_rsp_data,
    input logic                  tile_rsp_last,
    input logic                  tile_rsp_err,

    // ========================================================================
    // Ring head and beat read
    // ========================================================================
    output logic                  ring_head_valid,
    output tile_hdr_t             ring_head_hdr,
    output logic                  ring_head_hdr_err,
    output logic                  ring_head_rd_err,
    output logic [    SLOT_W-1:0] ring_head_slot,
    input  logic                  ring_head_pop,
    input  logic                  ring_rd_en,
    input  logic [BEAT_IDX_W-1:0] ring_rd_beat,
    output logic [AXI_DATA_W-1:0] ring_rd_data,

    output logic evt_tile_err
);

  pa_fill_req_if fill_req ();
  pa_hdr_if hdr ();
  pa_rd_if tile_rsp ();
  pa_ring_if ring ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign fill_req.valid      = fill_valid;
  assign fill_req.data       = fill_data;
  assign fill_ready          = fill_req.ready;

  assign lk_valid            = hdr.lk_valid;
  assign lk_entry            = hdr.lk_entry;
  assign lk_tx               = hdr.lk_tx;
  assign lk_ty               = hdr.lk_ty;
  assign hdr.lk_ready        = lk_ready;
  assign hdr.res_valid       = res_valid;
  assign hdr.res_entry       = res_entry;
  assign hdr.res_hdr         = res_hdr;
  assign hdr.res_err         = res_err;

  assign tile_rsp.req_valid  = tile_req_valid;
  assign tile_rsp.req_ready  = tile_req_ready;
  assign tile_rsp.req_addr   = tile_req_addr;
  assign tile_rsp.req_len    = tile_req_len;
  assign tile_rsp.req_tag    = tile_req_tag;
  assign tile_rsp.rsp_valid  = tile_rsp_valid;
  assign tile_rsp.rsp_tag    = tile_rsp_tag;
  assign tile_rsp.rsp_data   = tile_rsp_data;
  assign tile_rsp.rsp_last   = tile_rsp_last;
  assign tile_rsp.rsp_err    = tile_rsp_err;

  assign ring_head_valid     = ring.head_valid;
  assign ring_head_hdr       = ring.head_hdr;
  assign ring_head_hdr_err   = ring.head_hdr_err;
  assign ring_head_rd_err    = ring.head_rd_err;
  assign ring_head_slot      = ring.head_slot;
  assign ring.head_pop       = ring_head_pop;
  assign ring.rd_en          = ring_rd_en;
  assign ring.rd_beat        = ring_rd_beat;
  assign ring_rd_data        = ring.rd_data;

  // ==========================================================================
  // Fill ring
  // ==========================================================================
  pa_fill_ring u_fill_ring (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .flush       (flush),
      .abort       (abort),
      .fill_req    (fill_req),
      .hdr         (hdr),
      .tile_rsp    (tile_rsp),
      .ring        (ring),
      .evt_tile_err(evt_tile_err)
  );

endmodule
