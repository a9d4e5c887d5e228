// ============================================================================
// pa_persp_div_flat.sv : flat-port wrapper of one perspective divider lane
// ============================================================================

module pa_persp_div_flat (
    input logic clk_core,

    input  logic signed [56:0] nx,
    input  logic        [47:0] w,
    input  logic        [ 5:0] exponent,
    input  logic        [23:0] recip,
    input  logic        [12:0] n,
    output logic signed [31:0] quotient,
    output logic               coarse
);

  // ==========================================================================
  // Divider lane
  // ==========================================================================
  pa_persp_div u_div (
      .clk     (clk_core),
      .nx      (nx),
      .w       (w),
      .exponent(exponent),
      .recip   (recip),
      .n       (n),
      .quotient(quotient),
      .coarse  (coarse)
  );

endmodule
