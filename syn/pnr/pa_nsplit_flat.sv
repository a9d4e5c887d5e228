// ============================================================================
// pa_nsplit_flat.sv : one split-by-N lane of the coordinate generator
// ============================================================================

module pa_nsplit_flat (
    input logic clk_core,

    input  logic signed [31:0] value,
    input  logic        [12:0] n,
    input  logic        [30:0] n_recip,
    output logic signed [28:0] quotient,
    output logic        [11:0] remainder
);

  // ==========================================================================
  // Split lane
  // ==========================================================================
  pa_nsplit #(
      .VALUE_W(32),
      .QUOT_W (29)
  ) u_split (
      .clk      (clk_core),
      .value    (value),
      .n        (n),
      .n_recip  (n_recip),
      .quotient (quotient),
      .remainder(remainder)
  );

endmodule
