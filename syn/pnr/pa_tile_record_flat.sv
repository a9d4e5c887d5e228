// ============================================================================
// pa_tile_record_flat.sv : flat-port wrapper of the lookup record output
// ============================================================================

module pa_tile_record_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned QUAD_TILES = 12
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic discard,

    // ========================================================================
    // Gathered record
    // ========================================================================
    input  logic                       gather_pop,
    input  quad_rec_t                  gather_rec,
    input  logic      [QUAD_TILES-1:0] gather_pending,
    input  ticket_t   [QUAD_TILES-1:0] gather_ticket,
    input  ticket_t   [QUAD_TILES-1:0] gather_distance,
    output logic                       build_ready,
    output logic                       build_valid,

    // ========================================================================
    // Quad records
    // ========================================================================
    output logic      out_valid,
    output logic      rec_valid,
    input  logic      rec_ready,
    output quad_rec_t rec_data
);

  // ==========================================================================
  // Record output
  // ==========================================================================
  pa_tile_record #(
      .QUAD_TILES(QUAD_TILES)
  ) u_record (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .discard        (discard),
      .gather_pop     (gather_pop),
      .gather_rec     (gather_rec),
      .gather_pending (gather_pending),
      .gather_ticket  (gather_ticket),
      .gather_distance(gather_distance),
      .build_ready    (build_ready),
      .build_valid    (build_valid),
      .out_valid      (out_valid),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec_data       (rec_data)
  );

endmodule
