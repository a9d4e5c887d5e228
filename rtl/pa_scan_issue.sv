// ============================================================================
// pa_scan_issue.sv : prefetch filters, retries, header and tile requests
// ============================================================================

module pa_scan_issue
  import pa_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           live,
    input  logic                           walk_moved,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic          [  TILE_X_W-1:0] in_tx0,
    input  logic          [  TILE_X_W-1:0] in_tx1,
    input  logic          [  TILE_Y_W-1:0] in_ty0,
    input  logic          [  TILE_Y_W-1:0] in_ty1,
    input  logic                           in_prev_valid,
    input  logic          [  TILE_X_W-1:0] in_ptx0,
    input  logic          [  TILE_X_W-1:0] in_ptx1,
    input  logic          [  TILE_Y_W-1:0] in_pty0,
    input  logic          [  TILE_Y_W-1:0] in_pty1,
    input  logic          [   OUT_Y_W-1:0] in_y,
    input  logic          [   PROBE_W-1:0] in_k,
    input  logic          [   OUT_Y_W-1:0] reach_line,
    input  logic          [   OUT_X_W-1:0] reach_x,
    input  logic          [QUAD_SEQ_W-1:0] retired,
           pa_pref_if.gen                  pref,
    output logic          [ CNT_INC_W-1:0] cnt_pf_lookup,
    output logic          [ CNT_INC_W-1:0] cnt_pf_duplicate,
    output logic          [ CNT_INC_W-1:0] cnt_pf_retry,
    output logic          [ CNT_INC_W-1:0] cnt_pf_retry_lost
);

  localparam int unsigned Cands = 64;
  localparam int unsigned RetryDepth = 4;
  localparam int unsigned RetryCountW = $clog2(RetryDepth + 1);

  logic [    TILE_X_W-1:0]                  t_tx0;
  logic [    TILE_Y_W-1:0]                  t_ty0;
  logic [       Cands-1:0]                  t_mask;
  logic [     OUT_Y_W-1:0]                  t_y;
  logic [     PROBE_W-1:0]                  t_k;
  logic [CACHE_HALVES-1:0][      Cands-1:0] taken;
  logic [CACHE_HALVES-1:0]                  pick;
  logic [CACHE_HALVES-1:0]                  pick_dup;
  logic [CACHE_HALVES-1:0]                  accept;
  logic [CACHE_HALVES-1:0]                  retry_accept;
  logic [CACHE_HALVES-1:0]                  retry_lost;

  // Port and buffer state read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [CACHE_HALVES-1:0]                  offer_retry;
  logic [CACHE_HALVES-1:0][    OUT_Y_W-1:0] offer_y;
  logic [CACHE_HALVES-1:0][    PROBE_W-1:0] offer_k;
  logic [CACHE_HALVES-1:0][RetryCountW-1:0] retry_fill;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Filters
  // ==========================================================================
  pa_scan_filter u_filter (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .hdr_valid        (pref.hdr_valid),
      .hdr_ready        (pref.hdr_ready),
      .hdr_tx           (pref.hdr_tx),
      .hdr_ty           (pref.hdr_ty),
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

  // ==========================================================================
  // Cache halves
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    pa_scan_half u_half (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (clear),
        .live        (live),
        .walk_moved  (walk_moved),
        .half        (1'(h)),
        .t_tx0       (t_tx0),
        .t_ty0       (t_ty0),
        .t_mask      (t_mask),
        .t_y         (t_y),
        .t_k         (t_k),
        .taken       (taken[h]),
        .pick        (pick[h]),
        .pick_dup    (pick_dup[h]),
        .reach_line  (reach_line),
        .reach_x     (reach_x),
        .retired     (retired),
        .tile_valid  (pref.tile_valid[h]),
        .tile_ready  (pref.tile_ready[h]),
        .tile_tx     (pref.tile_tx[h]),
        .tile_ty     (pref.tile_ty[h]),
        .tile_drop   (pref.tile_drop[h]),
        .drop_tx     (pref.drop_tx[h]),
        .drop_ty     (pref.drop_ty[h]),
        .drop_seq    (pref.drop_seq[h]),
        .accept      (accept[h]),
        .retry_accept(retry_accept[h]),
        .retry_lost  (retry_lost[h]),
        .offer_retry (offer_retry[h]),
        .offer_y     (offer_y[h]),
        .offer_k     (offer_k[h]),
        .retry_fill  (retry_fill[h])
    );
  end

endmodule
