// ============================================================================
// pa_decomp.sv : tile decoder for constant, residual and raw tiles
// ============================================================================

module pa_decomp
  import pa_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                abort,
    input  rgb_t                fallback_color,
           pa_ring_if.dec       ring,
           pa_fill_done_if.fill done,
    output logic                cnt_hdr_error,
    output logic                evt_hdr_err
);

  localparam int unsigned BeatWidth = $clog2(SECTORS_PER_TILE);
  localparam int unsigned RowWidth = $clog2(TILE_DIM);
  localparam int unsigned TileBits = TILE_BYTES * 8;
  localparam int unsigned WindowBits = TILE_DIM * NUM_CH * BPR_WIDTH_MAX;
  localparam int unsigned OffsetWidth = $clog2(TILE_BYTES);
  localparam int unsigned SumWidth = $clog2(NUM_CH * BPR_WIDTH_MAX + 1);

  // ==========================================================================
  // Control
  // ==========================================================================
  logic                             land_valid;
  logic                             land_sel;
  logic [  BeatWidth-1:0]           land_beat;
  logic                             d_sel;
  logic [   RowWidth-1:0]           d_row;
  logic [OffsetWidth-1:0]           d_offset;
  logic                             d_go;
  logic                             d_last;
  logic                             d_single;
  logic                             d_raw;
  logic                             d_fail;
  logic                             d_hdr_fail;
  logic                             d_fmt_fail;
  logic [     SLOT_W-1:0]           d_slot;
  logic [   SumWidth-1:0]           d_sum;
  logic [     NUM_CH-1:0][     3:0] d_width;
  logic [     NUM_CH-1:0][CH_W-1:0] d_base;

  pa_decomp_ctrl u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .abort       (abort),
      .head_valid  (ring.head_valid),
      .head_hdr    (ring.head_hdr),
      .head_hdr_err(ring.head_hdr_err),
      .head_rd_err (ring.head_rd_err),
      .head_slot   (ring.head_slot),
      .head_pop    (ring.head_pop),
      .rd_en       (ring.rd_en),
      .rd_beat     (ring.rd_beat),
      .rd_fields   (ring.rd_data[BPR_FIELD_BITS-1:0]),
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

  // ==========================================================================
  // Tile buffers
  // ==========================================================================
  logic [TileBits-1:0] d_data;

  pa_decomp_bufs u_bufs (
      .clk       (clk),
      .land_valid(land_valid),
      .land_sel  (land_sel),
      .land_beat (land_beat),
      .land_data (ring.rd_data),
      .d_sel     (d_sel),
      .d_data    (d_data)
  );

  // ==========================================================================
  // Row extract and pixel unpacks
  // ==========================================================================
  logic [    NUM_CH-1:0][TILE_DIM-1:0][CH_W-1:0] raw_row;
  logic [WindowBits-1:0]                         window;
  logic [  TILE_DIM-1:0][  NUM_CH-1:0][CH_W-1:0] bpr_pix;

  pa_decomp_row u_row (
      .d_data  (d_data),
      .d_row   (d_row),
      .d_offset(d_offset),
      .raw_row (raw_row),
      .window  (window)
  );

  for (genvar col = 0; col < TILE_DIM; col++) begin : g_pixel
    pa_decomp_pixel u_pixel (
        .col   (RowWidth'(col)),
        .sum   (d_sum),
        .width (d_width),
        .base  (d_base),
        .window(window),
        .pixel (bpr_pix[col])
    );
  end

  // ==========================================================================
  // Tile register and completion
  // ==========================================================================
  pa_decomp_tile u_tile (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .abort          (abort),
      .fallback_color (fallback_color),
      .d_go           (d_go),
      .d_last         (d_last),
      .d_single       (d_single),
      .d_raw          (d_raw),
      .d_fail         (d_fail),
      .d_hdr_fail     (d_hdr_fail),
      .d_fmt_fail     (d_fmt_fail),
      .d_slot         (d_slot),
      .d_row          (d_row),
      .d_first        (d_data[PIX_W-1:0]),
      .raw_row        (raw_row),
      .bpr_pix        (bpr_pix),
      .wr_out_valid   (done.wr_valid),
      .wr_out_slot    (done.wr_slot),
      .wr_out_data    (done.wr_data),
      .done_out_valid (done.done_valid),
      .done_out_ticket(done.done_ticket),
      .done_out_slot  (done.done_slot),
      .done_out_err   (done.done_err),
      .cnt_hdr_error  (cnt_hdr_error),
      .evt_hdr_err    (evt_hdr_err)
  );

endmodule
