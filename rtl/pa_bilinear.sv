// ============================================================================
// pa_bilinear.sv : one pipelined bilinear filter
// ============================================================================

module pa_bilinear
  import pa_pkg::*;
(
    input  logic                          clk,
    input  logic [         3:0][CH_W-1:0] texel,
    input  logic [SUBPIX_W-1:0]           fx,
    input  logic [SUBPIX_W-1:0]           fy,
    output logic [   SCH_W-1:0]           value
);

  // Texels are indexed {row_step, col_step}
  localparam int unsigned OneW = SUBPIX_W + 1;
  localparam int unsigned WeightW = 2 * SUBPIX_W + 1;
  localparam int unsigned ProdW = CH_W + WeightW;
  localparam int unsigned SumW = ProdW + 1;
  localparam logic [OneW-1:0] One = OneW'(1 << SUBPIX_W);
  localparam int unsigned RoundShift = 2 * SUBPIX_W - FRAC_OUT_W;

  // ==========================================================================
  // Weights
  // ==========================================================================
  logic [OneW-1:0]              wx0;
  logic [OneW-1:0]              wx1;
  logic [OneW-1:0]              wy0;
  logic [OneW-1:0]              wy1;
  logic [     3:0][   CH_W-1:0] texel_q;
  logic [     3:0][WeightW-1:0] weight_q;

  assign wx0 = One - OneW'(fx);
  assign wx1 = OneW'(fx);
  assign wy0 = One - OneW'(fy);
  assign wy1 = OneW'(fy);

  always_ff @(posedge clk) begin
    texel_q     <= texel;
    weight_q[0] <= WeightW'(wx0 * wy0);
    weight_q[1] <= WeightW'(wx1 * wy0);
    weight_q[2] <= WeightW'(wx0 * wy1);
    weight_q[3] <= WeightW'(wx1 * wy1);
  end

  // ==========================================================================
  // Products
  // ==========================================================================
  logic [1:0][SumW-1:0] pair_q;

  always_ff @(posedge clk) begin
    pair_q[0] <= SumW'(texel_q[0] * weight_q[0]) + SumW'(texel_q[1] * weight_q[1]);
    pair_q[1] <= SumW'(texel_q[2] * weight_q[2]) + SumW'(texel_q[3] * weight_q[3]);
  end

  // ==========================================================================
  // Sum and round
  // ==========================================================================
  logic [SumW:0] total;

  assign total = (SumW + 1)'(pair_q[0]) + (SumW + 1)'(pair_q[1]) + (SumW + 1)'(1 << (RoundShift - 1));

  always_ff @(posedge clk) begin
    value <= SCH_W'(total >> RoundShift);
  end

endmodule
