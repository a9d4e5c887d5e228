// ============================================================================
// pa_decomp_ctrl_flat.sv : flat-port wrapper of the decoder control
// ============================================================================

module pa_decomp_ctrl_flat
  import pa_pkg::*;
#(
    localparam int unsigned BEAT_W   = $clog2(SECTORS_PER_TILE),
    localparam int unsigned ROW_W    = $clog2(TILE_DIM),
    localparam int unsigned OFFSET_W = $clog2(TILE_BYTES),
    localparam int unsigned SUM_W    = $clog2(NUM_CH * BPR_WIDTH_MAX + 1)
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic flush,
    input logic abort,

    // ========================================================================
    // Fill ring head and beat read
    // ========================================================================
    input  logic                           head_valid,
    input  tile_hdr_t                      head_hdr,
    input  logic                           head_hdr_err,
    input  logic                           head_rd_err,
    input  logic      [        SLOT_W-1:0] head_slot,
    output logic                           head_pop,
    output logic                           rd_en,
    output logic      [        BEAT_W-1:0] rd_beat,
    input  logic      [BPR_FIELD_BITS-1:0] rd_fields,

    // ========================================================================
    // Beat landing and decode step
    // ========================================================================
    output logic                             land_valid,
    output logic                             land_sel,
    output logic [  BEAT_W-1:0]              land_beat,
    output logic                             d_sel,
    output logic [   ROW_W-1:0]              d_row,
    output logic [OFFSET_W-1:0]              d_offset,
    output logic                             d_go,
    output logic                             d_last,
    output logic                             d_single,
    output logic                             d_raw,
    output logic                             d_fail,
    output logic                             d_hdr_fail,
    output logic                             d_fmt_fail,
    output logic [  SLOT_W-1:0]              d_slot,
    output logic [   SUM_W-1:0]              d_sum,
    output logic [  NUM_CH-1:0][     3:0]    d_width,
    output logic [  NUM_CH-1:0][CH_W-1:0]    d_base
);

  // ==========================================================================
  // Decoder control
  // ==========================================================================
  pa_decomp_ctrl u_ctrl (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .flush       (flush),
      .abort       (abort),
      .head_valid  (head_valid),
      .head_hdr    (head_hdr),
      .head_hdr_err(head_hdr_err),
      .head_rd_err (head_rd_err),
      .head_slot   (head_slot),
      .head_pop    (head_pop),
      .rd_en       (rd_en),
      .rd_beat     (rd_beat),
      .rd_fields   (rd_fields),
      .land_valid  (land_valid),
      .land_sel    (land_sel),
      .land_beat   (land_beat),
      .d_sel       (d_sel),
      .d_row       (d_row),
      .d_offset    (d_offset),
      .d_go        (d_go),
      .d_last      (d_last),
      .d_single    (d_single),
      .d_raw       (d_raw),
      .d_fail      (d_fail),
      .d_hdr_fail  (d_hdr_fail),
      .d_fmt_fail  (d_fmt_fail),
      .d_slot      (d_slot),
      .d_sum       (d_sum),
      .d_width     (d_width),
      .d_base      (d_base)
  );

endmodule
