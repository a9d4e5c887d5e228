// ============================================================================
// pa_scan_issue_flat.sv : flat-port wrapper of the prefetch request filter
// ============================================================================

module pa_scan_issue_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and walk position
    // ========================================================================
    input logic                  clear,
    input logic                  live,
    input logic                  walk_moved,
    input logic [   OUT_Y_W-1:0] reach_line,
    input logic [   OUT_X_W-1:0] reach_x,
    input logic [QUAD_SEQ_W-1:0] retired,

    // ========================================================================
    // Tile boxes
    // ========================================================================
    input  logic                in_valid,
    output logic                in_ready,
    input  logic [TILE_X_W-1:0] in_tx0,
    input  logic [TILE_X_W-1:0] in_tx1,
    input  logic [TILE_Y_W-1:0] in_ty0,
    input  logic [TILE_Y_W-1:0] in_ty1,
    input  logic                in_prev_valid,
    input  logic [TILE_X_W-1:0] in_ptx0,
    input  logic [TILE_X_W-1:0] in_ptx1,
    input  logic [TILE_Y_W-1:0] in_pty0,
    input  logic [TILE_Y_W-1:0] in_pty1,
    input  logic [ OUT_Y_W-1:0] in_y,
    input  logic [ PROBE_W-1:0] in_k,

    // ========================================================================
    // Tile and header prefetch
    // ========================================================================
    output logic [CACHE_HALVES-1:0]                 pref_tile_valid,
    input  logic [CACHE_HALVES-1:0]                 pref_tile_ready,
    output logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] pref_tile_tx,
    output logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] pref_tile_ty,
    input  logic [CACHE_HALVES-1:0]                 pref_tile_drop,
    input  logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] pref_drop_tx,
    input  logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] pref_drop_ty,
    input  logic [CACHE_HALVES-1:0][QUAD_SEQ_W-1:0] pref_drop_seq,
    output logic                                    pref_hdr_valid,
    input  logic                                    pref_hdr_ready,
    output logic [    TILE_X_W-1:0]                 pref_hdr_tx,
    output logic [    TILE_Y_W-1:0]                 pref_hdr_ty,

    // ========================================================================
    // Counters
    // ========================================================================
    output logic [CNT_INC_W-1:0] cnt_pf_lookup,
    output logic [CNT_INC_W-1:0] cnt_pf_duplicate,
    output logic [CNT_INC_W-1:0] cnt_pf_retry,
    output logic [CNT_INC_W-1:0] cnt_pf_retry_lost
);

  pa_pref_if pref ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign pref_tile_valid = pref.tile_valid;
  assign pref_tile_tx    = pref.tile_tx;
  assign pref_tile_ty    = pref.tile_ty;
  assign pref.tile_ready = pref_tile_ready;
  assign pref.tile_drop  = pref_tile_drop;
  assign pref.drop_tx    = pref_drop_tx;
  assign pref.drop_ty    = pref_drop_ty;
  assign pref.drop_seq   = pref_drop_seq;
  assign pref_hdr_valid  = pref.hdr_valid;
  assign pref_hdr_tx     = pref.hdr_tx;
  assign pref_hdr_ty     = pref.hdr_ty;
  assign pref.hdr_ready  = pref_hdr_ready;

  // ==========================================================================
  // Request filter
  // ==========================================================================
  pa_scan_issue u_issue (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .clear            (clear),
      .live             (live),
      .walk_moved       (walk_moved),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_tx0           (in_tx0),
      .in_tx1           (in_tx1),
      .in_ty0           (in_ty0),
      .in_ty1           (in_ty1),
      .in_prev_valid    (in_prev_valid),
      .in_ptx0          (in_ptx0),
      .in_ptx1          (in_ptx1),
      .in_pty0          (in_pty0),
      .in_pty1          (in_pty1),
      .in_y             (in_y),
      .in_k             (in_k),
      .reach_line       (reach_line),
      .reach_x          (reach_x),
      .retired          (retired),
      .pref             (pref),
      .cnt_pf_lookup    (cnt_pf_lookup),
      .cnt_pf_duplicate (cnt_pf_duplicate),
      .cnt_pf_retry     (cnt_pf_retry),
      .cnt_pf_retry_lost(cnt_pf_retry_lost)
  );

endmodule
