// ============================================================================
// pa_nsplit.sv : quotient and remainder by the cell area
// ============================================================================

module pa_nsplit #(
    parameter int unsigned VALUE_W = 32,
    parameter int unsigned QUOT_W  = 29
) (
    input  logic                      clk,
    input  logic signed [VALUE_W-1:0] value,
    input  logic        [       12:0] n,
    input  logic        [       30:0] n_recip,
    output logic signed [ QUOT_W-1:0] quotient,
    output logic        [       11:0] remainder
);

  // n_recip is ceil(2^33 / n). For |value| < 2^31 the estimate is off by at
  // most one, and the remainder test fixes it.
  localparam int unsigned ProdW = VALUE_W + 31;
  localparam int unsigned QnW = QUOT_W + 13;

  logic signed [VALUE_W-1:0] value_d[5];
  logic        [  ProdW-1:0] prod_2;
  logic signed [ QUOT_W-1:0] q0_3;
  logic signed [ QUOT_W-1:0] q0_4;
  logic signed [ QUOT_W-1:0] q0_5;
  // The remainder needs only the low bits of the back product.
  // verilator lint_off UNUSEDSIGNAL
  logic        [    QnW-1:0] qn_5;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [       15:0] rem;

  always_ff @(posedge clk) begin
    value_d[0] <= value;
    for (int k = 1; k < 5; k++) begin
      value_d[k] <= value_d[k-1];
    end
  end

  // ==========================================================================
  // Estimate
  // ==========================================================================
  pa_mult #(
      .A_W     (VALUE_W),
      .B_W     (31),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_estimate (
      .clk(clk),
      .a  (value),
      .b  (n_recip),
      .p  (prod_2)
  );

  always_ff @(posedge clk) begin
    q0_3 <= QUOT_W'($signed(prod_2) >>> 33);
    q0_4 <= q0_3;
    q0_5 <= q0_4;
  end

  pa_mult #(
      .A_W     (QUOT_W),
      .B_W     (13),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_back (
      .clk(clk),
      .a  (q0_3),
      .b  (n),
      .p  (qn_5)
  );

  // ==========================================================================
  // Remainder correction
  // ==========================================================================
  assign rem = 16'(value_d[4]) - 16'(qn_5);

  always_ff @(posedge clk) begin
    if (rem < 0) begin
      quotient  <= q0_5 - 1'b1;
      remainder <= 12'(rem + $signed({3'b000, n}));
    end else if (rem >= $signed({3'b000, n})) begin
      quotient  <= q0_5 + 1'b1;
      remainder <= 12'(rem - $signed({3'b000, n}));
    end else begin
      quotient  <= q0_5;
      remainder <= 12'(rem);
    end
  end

endmodule
