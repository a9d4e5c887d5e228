// ============================================================================
// pa_sync_bit.sv : multi-stage single-bit synchronizer
// ============================================================================

module pa_sync_bit #(
    parameter int unsigned STAGES      = 2,
    parameter bit          RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  if (STAGES < 2) begin : g_bad_stages
    $error("pa_sync_bit needs at least two stages");
  end

  // Only the last stage may fan out, because the first can go metastable.
  (* async_reg = "true" *) logic [STAGES-1:0] chain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain <= {STAGES{RESET_VALUE}};
    end else begin
      chain <= {chain[STAGES-2:0], d};
    end
  end

  assign q = chain[STAGES-1];

endmodule
