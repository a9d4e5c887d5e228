// ============================================================================
// pa_mesh_split_flat.sv : one split-by-N lane of the mesh walk
// ============================================================================

module pa_mesh_split_flat (
    input logic clk_core,

    input  logic signed [28:0] value,
    input  logic        [12:0] n,
    input  logic        [30:0] n_recip,
    output logic signed [17:0] quotient,
    output logic        [11:0] remainder
);

  // ==========================================================================
  // Split lane
  // ==========================================================================
  pa_nsplit #(
      .VALUE_W(29),
      .QUOT_W (18)
  ) u_split (
      .clk      (clk_core),
      .value    (value),
      .n        (n),
      .n_recip  (n_recip),
      .quotient (quotient),
      .remainder(remainder)
  );

endmodule
