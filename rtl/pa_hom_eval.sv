// ============================================================================
// pa_hom_eval.sv : exact homography terms of the four quad pixels
// ============================================================================

module pa_hom_eval
  import pa_pkg::*;
(
    input  logic                             clk,
    input  homography_t                      hom,
    input  logic        [ OUT_X_W-1:0]       x0,
    input  logic        [ OUT_Y_W-1:0]       y,
    input  logic        [        12:0]       n,
    output logic signed [QUAD_PIX-1:0][48:0] w,
    output logic signed [QUAD_PIX-1:0][56:0] nx,
    output logic signed [QUAD_PIX-1:0][56:0] ny
);

  // w is ready 4 clocks after the inputs, nx and ny after 6.

  // ==========================================================================
  // Products with the pixel position
  // ==========================================================================
  logic [43:0] ax_2;
  logic [43:0] by_2;
  logic [43:0] dx_2;
  logic [43:0] ey_2;
  logic [43:0] gx_2;
  logic [43:0] hy_2;
  logic [44:0] na_2;
  logic [44:0] nd_2;

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_ax (
      .clk(clk),
      .a  (hom.a),
      .b  (x0),
      .p  (ax_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_by (
      .clk(clk),
      .a  (hom.b),
      .b  (y),
      .p  (by_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_dx (
      .clk(clk),
      .a  (hom.d),
      .b  (x0),
      .p  (dx_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_ey (
      .clk(clk),
      .a  (hom.e),
      .b  (y),
      .p  (ey_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_gx (
      .clk(clk),
      .a  (hom.g),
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
      .a  (hom.h),
      .b  (y),
      .p  (hy_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (13),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_na (
      .clk(clk),
      .a  (hom.a),
      .b  (n),
      .p  (na_2)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (13),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_nd (
      .clk(clk),
      .a  (hom.d),
      .b  (n),
      .p  (nd_2)
  );

  // ==========================================================================
  // Sums for pixel 0
  // ==========================================================================
  coef_t c_1;
  coef_t c_2;
  coef_t f_1;
  coef_t f_2;
  coef_t g_1;
  coef_t g_2;
  coef_t i_1;
  coef_t i_2;

  always_ff @(posedge clk) begin
    c_1 <= hom.c;
    c_2 <= c_1;
    f_1 <= hom.f;
    f_2 <= f_1;
    g_1 <= hom.g;
    g_2 <= g_1;
    i_1 <= hom.i;
    i_2 <= i_1;
  end

  logic signed [45:0] x_3;
  logic signed [45:0] y_3;
  logic signed [48:0] w_3;
  logic signed [44:0] na_3;
  logic signed [44:0] nd_3;
  logic signed [33:0] g_step_3[QUAD_PIX];

  always_ff @(posedge clk) begin
    x_3 <= 46'($signed(ax_2)) + 46'($signed(by_2)) + 46'(c_2);
    y_3 <= 46'($signed(dx_2)) + 46'($signed(ey_2)) + 46'(f_2);
    w_3 <= 49'($signed({i_2, 16'd0})) + 49'($signed(gx_2)) + 49'($signed(hy_2));
    na_3 <= na_2;
    nd_3 <= nd_2;
    g_step_3[0] <= '0;
    g_step_3[1] <= 34'(g_2);
    g_step_3[2] <= 34'(g_2) <<< 1;
    g_step_3[3] <= 34'(g_2) + (34'(g_2) <<< 1);
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // The products fit in 57 bits, so the top bits are not read.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [59:0] nx0_5;
  logic signed [59:0] ny0_5;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [47:0] na_step_4[QUAD_PIX];
  logic signed [47:0] nd_step_4[QUAD_PIX];
  logic signed [47:0] na_step_5[QUAD_PIX];
  logic signed [47:0] nd_step_5[QUAD_PIX];

  pa_mult #(
      .A_W     (46),
      .B_W     (13),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_nx (
      .clk(clk),
      .a  (x_3),
      .b  (n),
      .p  (nx0_5[58:0])
  );

  pa_mult #(
      .A_W     (46),
      .B_W     (13),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_ny (
      .clk(clk),
      .a  (y_3),
      .b  (n),
      .p  (ny0_5[58:0])
  );

  assign nx0_5[59] = nx0_5[58];
  assign ny0_5[59] = ny0_5[58];

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      w[k]         <= w_3 + 49'(g_step_3[k]);
      na_step_4[k] <= 48'(na_3) * 48'(k);
      nd_step_4[k] <= 48'(nd_3) * 48'(k);
      na_step_5[k] <= na_step_4[k];
      nd_step_5[k] <= nd_step_4[k];
      nx[k]        <= 57'(nx0_5) + 57'(na_step_5[k]);
      ny[k]        <= 57'(ny0_5) + 57'(nd_step_5[k]);
    end
  end

endmodule
