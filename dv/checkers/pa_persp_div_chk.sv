// ============================================================================
// pa_persp_div_chk.sv : divider remainder stays within its correction
// ============================================================================

module pa_persp_div_chk (
    input logic               clk,
    input logic signed [51:0] remainder,
    input logic        [47:0] w,
    input logic               coarse
);

  logic [5:0] settle;
  logic       settled;

  // Operand registers are not reset, so the first clocks after start-up may
  // hold unrelated values.
  always_ff @(posedge clk) begin
    if (settle != '1) begin
      settle <= settle + 1'b1;
    end
  end

  initial settle = '0;

  assign settled = settle == '1;

  a_step_range :
  assert property (@(posedge clk) settled && !coarse && w >= (48'd1 << 28)
                   |-> remainder >= -$signed(
      {3'b000, w, 1'b0}
  ) && remainder < $signed(
      {4'b0000, w}
  ) + $signed(
      {3'b000, w, 1'b0}
  ))
  else $error("divider remainder %0d outside [-2W, 3W) for W %0d", remainder, w);

endmodule
