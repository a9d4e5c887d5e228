// ============================================================================
// pa_hom_w.sv : homography denominator of the four quad pixels
// ============================================================================

module pa_hom_w
  import pa_pkg::*;
(
    input  logic                             clk,
    input  coef_t                            x_coef,
    input  coef_t                            y_coef,
    input  coef_t                            offset,
    input  logic        [ OUT_X_W-1:0]       x0,
    input  logic        [ OUT_Y_W-1:0]       y,
    output logic signed [QUAD_PIX-1:0][48:0] w
);

  // ==========================================================================
  // Products with the pixel position
  // ==========================================================================
  logic [43:0] gx_2;
  logic [43:0] hy_2;

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_gx (
      .clk(clk),
      .a  (x_coef),
      .b  (x0),
      .p  (gx_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_hy (
      .clk(clk),
      .a  (y_coef),
      .b  (y),
      .p  (hy_2)
  );

  // ==========================================================================
  // Sum for pixel 0 and the steps along x
  // ==========================================================================
  coef_t g_1;
  coef_t g_2;
  coef_t i_1;
  coef_t i_2;

  always_ff @(posedge clk) begin
    g_1 <= x_coef;
    g_2 <= g_1;
    i_1 <= offset;
    i_2 <= i_1;
  end

  logic signed [48:0] w_3;
  logic signed [33:0] g_step_3[QUAD_PIX];

  always_ff @(posedge clk) begin
    w_3 <= 49'($signed({i_2, 16'd0})) + 49'($signed(gx_2)) + 49'($signed(hy_2));
    g_step_3[0] <= '0;
    g_step_3[1] <= 34'(g_2);
    g_step_3[2] <= 34'(g_2) <<< 1;
    g_step_3[3] <= 34'(g_2) + (34'(g_2) <<< 1);
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      w[k] <= w_3 + 49'(g_step_3[k]);
    end
  end

endmodule
