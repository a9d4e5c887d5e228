// ============================================================================
// pa_sample_window_flat.sv : flat-port wrapper of one channel window
// ============================================================================

module pa_sample_window_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,

    // ========================================================================
    // Window of the issued record and store words
    // ========================================================================
    input logic                                         issue,
    input win_t                                         head_win,
    input logic                                         read_valid,
    input bank_word_t [CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_rdata,
    input logic       [CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_rerr,

    // ========================================================================
    // Texel window
    // ========================================================================
    output logic [WIN_ROWS-1:0][WIN_COLS-1:0][CH_W-1:0] window,
    output logic [WIN_ROWS-1:0][WIN_COLS-1:0]           window_err
);

  // ==========================================================================
  // Channel window
  // ==========================================================================
  pa_sample_window u_window (
      .clk       (clk_core),
      .issue     (issue),
      .head_win  (head_win),
      .read_valid(read_valid),
      .rdata     (store_rdata),
      .rerr      (store_rerr),
      .window    (window),
      .window_err(window_err)
  );

endmodule
