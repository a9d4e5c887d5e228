// ============================================================================
// pa_hom_axis.sv : homography numerator of one axis times N
// ============================================================================

module pa_hom_axis
  import pa_pkg::*;
(
    input  logic                                  clk,
    input  coef_t                                 x_coef,
    input  coef_t                                 y_coef,
    input  coef_t                                 offset,
    input  logic        [ OUT_X_W-1:0]            x0,
    input  logic        [ OUT_Y_W-1:0]            y,
    input  logic        [  AREA_W-1:0]            n,
    output logic signed [QUAD_PIX-1:0][NUM_W-1:0] term
);

  localparam int unsigned XProdW = COEF_W + OUT_X_W;
  localparam int unsigned YProdW = COEF_W + OUT_Y_W;
  localparam int unsigned NStepW = COEF_W + AREA_W;
  localparam int unsigned SumW = XProdW + 2;
  localparam int unsigned BaseW = SumW + AREA_W;
  localparam int unsigned StepW = 48;

  // ==========================================================================
  // Products with the pixel position
  // ==========================================================================
  logic [XProdW-1:0] px_2;
  logic [YProdW-1:0] py_2;
  logic [NStepW-1:0] nstep_2;

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_x (
      .clk(clk),
      .a  (x_coef),
      .b  (x0),
      .p  (px_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_y (
      .clk(clk),
      .a  (y_coef),
      .b  (y),
      .p  (py_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (AREA_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_n (
      .clk(clk),
      .a  (x_coef),
      .b  (n),
      .p  (nstep_2)
  );

  // ==========================================================================
  // Sum for pixel 0
  // ==========================================================================
  coef_t offset_1;
  coef_t offset_2;

  always_ff @(posedge clk) begin
    offset_1 <= offset;
    offset_2 <= offset_1;
  end

  logic signed [  SumW-1:0] sum_3;
  logic signed [NStepW-1:0] nstep_3;

  always_ff @(posedge clk) begin
    sum_3   <= SumW'($signed(px_2)) + SumW'($signed(py_2)) + SumW'(offset_2);
    nstep_3 <= nstep_2;
  end

  // ==========================================================================
  // Pixel terms
  // ==========================================================================
  // The product fits in 57 bits, so its top bits are not read.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [  BaseW:0] base_5;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [StepW-1:0] step_4 [QUAD_PIX];
  logic signed [StepW-1:0] step_5 [QUAD_PIX];

  pa_mult #(
      .A_W     (SumW),
      .B_W     (AREA_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_sum (
      .clk(clk),
      .a  (sum_3),
      .b  (n),
      .p  (base_5[BaseW-1:0])
  );

  assign base_5[BaseW] = base_5[BaseW-1];

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      step_4[k] <= StepW'(nstep_3) * StepW'(k);
      step_5[k] <= step_4[k];
      term[k]   <= NUM_W'(base_5) + NUM_W'(step_5[k]);
    end
  end

endmodule
