// ============================================================================
// pa_recip_flat.sv : flat-port wrapper of one reciprocal lane
// ============================================================================

module pa_recip_flat (
    input logic clk_core,

    input  logic [47:0] w,
    output logic [ 5:0] exponent,
    output logic [23:0] recip
);

  // ==========================================================================
  // Reciprocal lane
  // ==========================================================================
  pa_recip u_recip (
      .clk     (clk_core),
      .w       (w),
      .exponent(exponent),
      .recip   (recip)
  );

endmodule
