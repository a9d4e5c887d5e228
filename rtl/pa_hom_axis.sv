// ============================================================================
// pa_hom_axis.sv : homography numerator of one axis times N
// ============================================================================

module pa_hom_axis
  import pa_pkg::*;
(
    input  logic                             clk,
    input  coef_t                            x_coef,
    input  coef_t                            y_coef,
    input  coef_t                            offset,
    input  logic        [ OUT_X_W-1:0]       x0,
    input  logic        [ OUT_Y_W-1:0]       y,
    input  logic        [        12:0]       n,
    output logic signed [QUAD_PIX-1:0][56:0] term
);

  // ==========================================================================
  // Products with the pixel position
  // ==========================================================================
  logic [43:0] px_2;
  logic [43:0] py_2;
  logic [44:0] nstep_2;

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
      .B_W     (13),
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

  logic signed [45:0] sum_3;
  logic signed [44:0] nstep_3;

  always_ff @(posedge clk) begin
    sum_3   <= 46'($signed(px_2)) + 46'($signed(py_2)) + 46'(offset_2);
    nstep_3 <= nstep_2;
  end

  // ==========================================================================
  // Pixel terms
  // ==========================================================================
  // The product fits in 57 bits, so its top bits are not read.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [59:0] base_5;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [47:0] step_4[QUAD_PIX];
  logic signed [47:0] step_5[QUAD_PIX];

  pa_mult #(
      .A_W     (46),
      .B_W     (13),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_sum (
      .clk(clk),
      .a  (sum_3),
      .b  (n),
      .p  (base_5[58:0])
  );

  assign base_5[59] = base_5[58];

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      step_4[k] <= 48'(nstep_3) * 48'(k);
      step_5[k] <= step_4[k];
      term[k]   <= 57'(base_5) + 57'(step_5[k]);
    end
  end

endmodule
