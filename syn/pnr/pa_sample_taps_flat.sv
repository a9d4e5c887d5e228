// ============================================================================
// pa_sample_taps_flat.sv : flat-port wrapper of one lane's texel selection
// ============================================================================

module pa_sample_taps_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,

    // ========================================================================
    // Taps of the issued record and channel window
    // ========================================================================
    input logic                                        issue,
    input tap_t                                        head_tap,
    input logic                                        read_valid,
    input logic [WIN_ROWS-1:0][WIN_COLS-1:0][CH_W-1:0] window,
    input logic [WIN_ROWS-1:0][WIN_COLS-1:0]           window_err,
    input logic [    CH_W-1:0]                         border,
    input logic [    CH_W-1:0]                         fallback,

    // ========================================================================
    // Filter inputs
    // ========================================================================
    output logic [         3:0][CH_W-1:0] texel,
    output logic                          err,
    output logic [SUBPIX_W-1:0]           fx,
    output logic [SUBPIX_W-1:0]           fy
);

  // ==========================================================================
  // Texel selection
  // ==========================================================================
  pa_sample_taps u_taps (
      .clk       (clk_core),
      .issue     (issue),
      .head_tap  (head_tap),
      .read_valid(read_valid),
      .window    (window),
      .window_err(window_err),
      .border    (border),
      .fallback  (fallback),
      .texel     (texel),
      .err       (err),
      .fx        (fx),
      .fy        (fy)
  );

endmodule
