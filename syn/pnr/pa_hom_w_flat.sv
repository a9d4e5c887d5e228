// ============================================================================
// pa_hom_w_flat.sv : homography denominator of the quad for layout
// ============================================================================

module pa_hom_w_flat
  import pa_pkg::*;
(
    input logic clk_core,

    input  coef_t                            x_coef,
    input  coef_t                            y_coef,
    input  coef_t                            offset,
    input  logic        [ OUT_X_W-1:0]       x0,
    input  logic        [ OUT_Y_W-1:0]       y,
    output logic signed [QUAD_PIX-1:0][48:0] w
);

  // ==========================================================================
  // Denominator
  // ==========================================================================
  pa_hom_w u_w (
      .clk   (clk_core),
      .x_coef(x_coef),
      .y_coef(y_coef),
      .offset(offset),
      .x0    (x0),
      .y     (y),
      .w     (w)
  );

endmodule
