// ============================================================================
// pa_hom_axis_flat.sv : one homography numerator axis for layout
// ============================================================================

module pa_hom_axis_flat
  import pa_pkg::*;
(
    input logic clk_core,

    input  coef_t                            x_coef,
    input  coef_t                            y_coef,
    input  coef_t                            offset,
    input  logic        [ OUT_X_W-1:0]       x0,
    input  logic        [ OUT_Y_W-1:0]       y,
    input  logic        [        12:0]       n,
    output logic signed [QUAD_PIX-1:0][56:0] term
);

  // ==========================================================================
  // Numerator axis
  // ==========================================================================
  pa_hom_axis u_axis (
      .clk   (clk_core),
      .x_coef(x_coef),
      .y_coef(y_coef),
      .offset(offset),
      .x0    (x0),
      .y     (y),
      .n     (n),
      .term  (term)
  );

endmodule
