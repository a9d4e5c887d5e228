// ============================================================================
// pa_sample_taps.sv : texel selection of one filter lane
// ============================================================================

module pa_sample_taps
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        issue,
    input  tap_t                                        head_tap,
    input  logic                                        read_valid,
    input  logic [WIN_ROWS-1:0][WIN_COLS-1:0][CH_W-1:0] window,
    input  logic [WIN_ROWS-1:0][WIN_COLS-1:0]           window_err,
    input  logic [    CH_W-1:0]                         border,
    input  logic [    CH_W-1:0]                         fallback,
    output logic [         3:0][    CH_W-1:0]           texel,
    output logic                                        err,
    output logic [SUBPIX_W-1:0]                         fx,
    output logic [SUBPIX_W-1:0]                         fy
);

  // ==========================================================================
  // Read and window stages
  // ==========================================================================
  tap_t read_tap;
  tap_t win_tap;

  always_ff @(posedge clk) begin
    if (issue) begin
      read_tap <= head_tap;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      win_tap <= read_tap;
    end
  end

  // ==========================================================================
  // Tap selection
  // ==========================================================================
  always_comb begin
    err = 1'b0;
    for (int t = 0; t < 4; t++) begin
      logic [WIN_ROW_W-1:0] row;
      logic [WIN_COL_W-1:0] col;
      row = win_tap.row + WIN_ROW_W'(t[1] && win_tap.row_step);
      col = win_tap.col + WIN_COL_W'(t[0] && win_tap.col_step);
      if (win_tap.outside[t]) begin
        texel[t] = border;
      end else if (window_err[row][col]) begin
        texel[t] = fallback;
        err      = 1'b1;
      end else begin
        texel[t] = window[row][col];
      end
    end
  end

  assign fx = win_tap.fx;
  assign fy = win_tap.fy;

endmodule
