// ============================================================================
// pa_hom_eval_flat.sv : flat-port wrapper of the homography evaluator
// ============================================================================

module pa_hom_eval_flat
  import pa_pkg::*;
(
    input logic clk_core,

    // ========================================================================
    // Pose and position
    // ========================================================================
    input homography_t               hom,
    input logic        [OUT_X_W-1:0] x0,
    input logic        [OUT_Y_W-1:0] y,
    input logic        [       12:0] n,

    // ========================================================================
    // Projective terms per pixel
    // ========================================================================
    output logic signed [QUAD_PIX-1:0][48:0] w,
    output logic signed [QUAD_PIX-1:0][56:0] nx,
    output logic signed [QUAD_PIX-1:0][56:0] ny
);

  // ==========================================================================
  // Homography evaluator
  // ==========================================================================
  pa_hom_eval u_hom (
      .clk(clk_core),
      .hom(hom),
      .x0 (x0),
      .y  (y),
      .n  (n),
      .w  (w),
      .nx (nx),
      .ny (ny)
  );

endmodule
