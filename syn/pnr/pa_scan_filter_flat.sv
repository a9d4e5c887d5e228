// ============================================================================
// pa_scan_filter_flat.sv : flat-port wrapper of the prefetch filters
// ============================================================================

module pa_scan_filter_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control
    // ========================================================================
    input logic clear,

    // ========================================================================
    // Probe boxes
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
    // Header prefetch
    // ========================================================================
    output logic                hdr_valid,
    input  logic                hdr_ready,
    output logic [TILE_X_W-1:0] hdr_tx,
    output logic [TILE_Y_W-1:0] hdr_ty,

    // ========================================================================
    // Tile stage
    // ========================================================================
    output logic [    TILE_X_W-1:0]       t_tx0,
    output logic [    TILE_Y_W-1:0]       t_ty0,
    output logic [            63:0]       t_mask,
    output logic [     OUT_Y_W-1:0]       t_y,
    output logic [     PROBE_W-1:0]       t_k,
    input  logic [CACHE_HALVES-1:0][63:0] taken,
    input  logic [CACHE_HALVES-1:0]       pick,
    input  logic [CACHE_HALVES-1:0]       pick_dup,

    // ========================================================================
    // Counters
    // ========================================================================
    input  logic [CACHE_HALVES-1:0] accept,
    input  logic [CACHE_HALVES-1:0] retry_accept,
    input  logic [CACHE_HALVES-1:0] retry_lost,
    output logic [   CNT_INC_W-1:0] cnt_pf_lookup,
    output logic [   CNT_INC_W-1:0] cnt_pf_duplicate,
    output logic [   CNT_INC_W-1:0] cnt_pf_retry,
    output logic [   CNT_INC_W-1:0] cnt_pf_retry_lost
);

  // ==========================================================================
  // Prefetch filters
  // ==========================================================================
  pa_scan_filter u_filter (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .clear            (clear),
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
      .hdr_valid        (hdr_valid),
      .hdr_ready        (hdr_ready),
      .hdr_tx           (hdr_tx),
      .hdr_ty           (hdr_ty),
      .t_tx0            (t_tx0),
      .t_ty0            (t_ty0),
      .t_mask           (t_mask),
      .t_y              (t_y),
      .t_k              (t_k),
      .taken            (taken),
      .pick             (pick),
      .pick_dup         (pick_dup),
      .accept           (accept),
      .retry_accept     (retry_accept),
      .retry_lost       (retry_lost),
      .cnt_pf_lookup    (cnt_pf_lookup),
      .cnt_pf_duplicate (cnt_pf_duplicate),
      .cnt_pf_retry     (cnt_pf_retry),
      .cnt_pf_retry_lost(cnt_pf_retry_lost)
  );

endmodule
