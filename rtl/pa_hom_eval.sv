// ============================================================================
// pa_hom_eval.sv : exact homography terms of the four quad pixels
// ============================================================================

module pa_hom_eval
  import pa_pkg::*;
(
    input  logic                             clk,
    input  homography_t                      hom,
    input  logic        [ OUT_X_W-1:0]       x0,
    input  logic        [ OUT_Y_W-1:0]       y,
    input  logic        [        12:0]       n,
    output logic signed [QUAD_PIX-1:0][48:0] w,
    output logic signed [QUAD_PIX-1:0][56:0] nx,
    output logic signed [QUAD_PIX-1:0][56:0] ny
);

  // w is ready 4 clocks after the inputs, nx and ny after 6.

  // ==========================================================================
  // Denominator
  // ==========================================================================
  pa_hom_w u_w (
      .clk   (clk),
      .x_coef(hom.g),
      .y_coef(hom.h),
      .offset(hom.i),
      .x0    (x0),
      .y     (y),
      .w     (w)
  );

  // ==========================================================================
  // Numerators
  // ==========================================================================
  pa_hom_axis u_axis_x (
      .clk   (clk),
      .x_coef(hom.a),
      .y_coef(hom.b),
      .offset(hom.c),
      .x0    (x0),
      .y     (y),
      .n     (n),
      .term  (nx)
  );

  pa_hom_axis u_axis_y (
      .clk   (clk),
      .x_coef(hom.d),
      .y_coef(hom.e),
      .offset(hom.f),
      .x0    (x0),
      .y     (y),
      .n     (n),
      .term  (ny)
  );

endmodule
