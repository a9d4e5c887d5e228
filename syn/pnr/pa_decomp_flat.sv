// ============================================================================
// pa_decomp_flat.sv : flat-port wrapper of the tile decoder for layout
// ============================================================================

module pa_decomp_flat
  import pa_pkg::*;
#(
    localparam int unsigned BEAT_IDX_W = $clog2(SECTORS_PER_TILE)
) (
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and configuration
    // ========================================================================
    input logic flush,
    input logic abort,
    input rgb_t fallback_color,

    // ========================================================================
    // Fill ring head and beat read
    // ========================================================================
    input  logic                       ring_head_valid,
    input  tile_hdr_t                  ring_head_hdr,
    input  logic                       ring_head_hdr_err,
    input  logic                       ring_head_rd_err,
    input  logic      [    SLOT_W-1:0] ring_head_slot,
    output logic                       ring_head_pop,
    output logic                       ring_rd_en,
    output logic      [BEAT_IDX_W-1:0] ring_rd_beat,
    input  logic      [AXI_DATA_W-1:0] ring_rd_data,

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

    output logic cnt_hdr_error,
    output logic evt_hdr_err
);

  pa_ring_if ring ();
  pa_fill_done_if done ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign ring.head_valid   = ring_head_valid;
  assign ring.head_hdr     = ring_head_hdr;
  assign ring.head_hdr_err = ring_head_hdr_err;
  assign ring.head_rd_err  = ring_head_rd_err;
  assign ring.head_slot    = ring_head_slot;
  assign ring.rd_data      = ring_rd_data;
  assign ring_head_pop     = ring.head_pop;
  assign ring_rd_en        = ring.rd_en;
  assign ring_rd_beat      = ring.rd_beat;

  assign wr_valid          = done.wr_valid;
  assign wr_slot           = done.wr_slot;
  assign wr_data           = done.wr_data;
  assign done_valid        = done.done_valid;
  assign done_ticket       = done.done_ticket;
  assign done_slot         = done.done_slot;
  assign done_err          = done.done_err;

  // ==========================================================================
  // Tile decoder
  // ==========================================================================
  pa_decomp u_decomp (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .flush         (flush),
      .abort         (abort),
      .fallback_color(fallback_color),
      .ring          (ring),
      .done          (done),
      .cnt_hdr_error (cnt_hdr_error),
      .evt_hdr_err   (evt_hdr_err)
  );

endmodule
