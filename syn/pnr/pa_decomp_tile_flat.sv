// ============================================================================
// pa_decomp_tile_flat.sv : flat-port wrapper of the decoder tile register
// ============================================================================

module pa_decomp_tile_flat
  import pa_pkg::*;
#(
    localparam int unsigned ROW_W = $clog2(TILE_DIM)
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic flush,
    input logic abort,
    input rgb_t fallback_color,

    // ========================================================================
    // Decode step
    // ========================================================================
    input logic                                        d_go,
    input logic                                        d_last,
    input logic                                        d_single,
    input logic                                        d_raw,
    input logic                                        d_fail,
    input logic                                        d_hdr_fail,
    input logic                                        d_fmt_fail,
    input logic [  SLOT_W-1:0]                         d_slot,
    input logic [   ROW_W-1:0]                         d_row,
    input logic [   PIX_W-1:0]                         d_first,
    input logic [  NUM_CH-1:0][TILE_DIM-1:0][CH_W-1:0] raw_row,
    input logic [TILE_DIM-1:0][  NUM_CH-1:0][CH_W-1:0] bpr_pix,

    // ========================================================================
    // Store write and ticket completion
    // ========================================================================
    output logic                      wr_valid,
    output logic       [  SLOT_W-1:0] wr_slot,
    output tile_data_t                wr_data,
    output logic                      done_valid,
    output logic       [TICKET_W-1:0] done_ticket,
    output logic       [  SLOT_W-1:0] done_slot,
    output logic                      done_err,
    output logic                      cnt_hdr_error,
    output logic                      evt_hdr_err
);

  // ==========================================================================
  // Tile register and completion
  // ==========================================================================
  pa_decomp_tile u_tile (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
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
      .d_first        (d_first),
      .raw_row        (raw_row),
      .bpr_pix        (bpr_pix),
      .wr_out_valid   (wr_valid),
      .wr_out_slot    (wr_slot),
      .wr_out_data    (wr_data),
      .done_out_valid (done_valid),
      .done_out_ticket(done_ticket),
      .done_out_slot  (done_slot),
      .done_out_err   (done_err),
      .cnt_hdr_error  (cnt_hdr_error),
      .evt_hdr_err    (evt_hdr_err)
  );

endmodule
