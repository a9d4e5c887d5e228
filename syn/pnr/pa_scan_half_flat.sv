// ============================================================================
// pa_scan_half_flat.sv : flat-port wrapper of one prefetch cache half
// ============================================================================

module pa_scan_half_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control
    // ========================================================================
    input logic clear,
    input logic live,
    input logic walk_moved,
    input logic half,

    // ========================================================================
    // Tile stage
    // ========================================================================
    input  logic [TILE_X_W-1:0] t_tx0,
    input  logic [TILE_Y_W-1:0] t_ty0,
    input  logic [        63:0] t_mask,
    input  logic [ OUT_Y_W-1:0] t_y,
    input  logic [ PROBE_W-1:0] t_k,
    output logic [        63:0] taken,
    output logic                pick,
    output logic                pick_dup,

    // ========================================================================
    // Demand position
    // ========================================================================
    input logic [   OUT_Y_W-1:0] reach_line,
    input logic [   OUT_X_W-1:0] reach_x,
    input logic [QUAD_SEQ_W-1:0] retired,

    // ========================================================================
    // Tile port and drops
    // ========================================================================
    output logic                  tile_valid,
    input  logic                  tile_ready,
    output logic [  TILE_X_W-1:0] tile_tx,
    output logic [  TILE_Y_W-1:0] tile_ty,
    input  logic                  tile_drop,
    input  logic [  TILE_X_W-1:0] drop_tx,
    input  logic [  TILE_Y_W-1:0] drop_ty,
    input  logic [QUAD_SEQ_W-1:0] drop_seq,

    // ========================================================================
    // Events and retry state
    // ========================================================================
    output logic               accept,
    output logic               retry_accept,
    output logic               retry_lost,
    output logic               offer_retry,
    output logic [OUT_Y_W-1:0] offer_y,
    output logic [PROBE_W-1:0] offer_k,
    output logic [        2:0] retry_fill
);

  // ==========================================================================
  // Cache half
  // ==========================================================================
  pa_scan_half u_half (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .clear       (clear),
      .live        (live),
      .walk_moved  (walk_moved),
      .half        (half),
      .t_tx0       (t_tx0),
      .t_ty0       (t_ty0),
      .t_mask      (t_mask),
      .t_y         (t_y),
      .t_k         (t_k),
      .taken       (taken),
      .pick        (pick),
      .pick_dup    (pick_dup),
      .reach_line  (reach_line),
      .reach_x     (reach_x),
      .retired     (retired),
      .tile_valid  (tile_valid),
      .tile_ready  (tile_ready),
      .tile_tx     (tile_tx),
      .tile_ty     (tile_ty),
      .tile_drop   (tile_drop),
      .drop_tx     (drop_tx),
      .drop_ty     (drop_ty),
      .drop_seq    (drop_seq),
      .accept      (accept),
      .retry_accept(retry_accept),
      .retry_lost  (retry_lost),
      .offer_retry (offer_retry),
      .offer_y     (offer_y),
      .offer_k     (offer_k),
      .retry_fill  (retry_fill)
  );

endmodule
