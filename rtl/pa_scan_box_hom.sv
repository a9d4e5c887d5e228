// ============================================================================
// pa_scan_box_hom.sv : homography terms at both ends of a probe
// ============================================================================

module pa_scan_box_hom
  import pa_pkg::*;
#(
    localparam int unsigned NUM_ENDS    = 2,
    localparam int unsigned NUM_AXES    = 2,
    localparam int unsigned PROBE_NUM_W = 48,
    localparam int unsigned PROBE_DEN_W = 50
) (
    input  logic                                                         clk,
    input  logic        [ OUT_X_W-1:0]                                   in_x,
    input  logic        [ OUT_Y_W-1:0]                                   in_y,
    input  homography_t                                                  in_hom,
    output logic        [NUM_ENDS-1:0][   NUM_AXES-1:0][PROBE_NUM_W-1:0] out_num,
    output logic        [NUM_ENDS-1:0][PROBE_DEN_W-1:0]                  out_den,
    output logic        [NUM_ENDS-1:0]                                   out_low_w
);

  localparam int unsigned NumEnds = NUM_ENDS;
  localparam int unsigned NumAxes = NUM_AXES;
  localparam int unsigned XProdW = COEF_W + OUT_X_W;
  localparam int unsigned YProdW = COEF_W + OUT_Y_W;
  localparam int unsigned IShift = 16;

  typedef logic signed [PROBE_NUM_W-1:0] num_t;
  typedef logic signed [PROBE_DEN_W-1:0] den_t;

  // ==========================================================================
  // Homography at the probe start
  // ==========================================================================
  homography_t               hom_1;
  logic        [OUT_X_W-1:0] x_1;
  logic        [OUT_Y_W-1:0] y_1;

  always_ff @(posedge clk) begin
    hom_1 <= in_hom;
    x_1   <= in_x;
    y_1   <= in_y;
  end

  logic [XProdW-1:0] ax_3;
  logic [YProdW-1:0] by_3;
  logic [XProdW-1:0] dx_3;
  logic [YProdW-1:0] ey_3;
  logic [XProdW-1:0] gx_3;
  logic [YProdW-1:0] hy_3;

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_ax (
      .clk(clk),
      .a  (hom_1.a),
      .b  (x_1),
      .p  (ax_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_by (
      .clk(clk),
      .a  (hom_1.b),
      .b  (y_1),
      .p  (by_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_dx (
      .clk(clk),
      .a  (hom_1.d),
      .b  (x_1),
      .p  (dx_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_ey (
      .clk(clk),
      .a  (hom_1.e),
      .b  (y_1),
      .p  (ey_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_gx (
      .clk(clk),
      .a  (hom_1.g),
      .b  (x_1),
      .p  (gx_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_hy (
      .clk(clk),
      .a  (hom_1.h),
      .b  (y_1),
      .p  (hy_3)
  );

  // Constant terms and the step coefficients, aligned with the products
  coef_t [1:0][5:0] terms;

  always_ff @(posedge clk) begin
    terms[0] <= {hom_1.a, hom_1.c, hom_1.d, hom_1.f, hom_1.g, hom_1.i};
    terms[1] <= terms[0];
  end

  num_t  x_4;
  num_t  y_4;
  den_t  w_4;
  coef_t a_4;
  coef_t d_4;
  coef_t g_4;

  always_ff @(posedge clk) begin
    x_4 <= num_t'($signed(ax_3)) + num_t'($signed(by_3)) + num_t'(terms[1][4]);
    y_4 <= num_t'($signed(dx_3)) + num_t'($signed(ey_3)) + num_t'(terms[1][2]);
    w_4 <= den_t'($signed(
        {terms[1][0], IShift'(0)}
    )) + den_t'($signed(
        gx_3
    )) + den_t'($signed(
        hy_3
    ));
    a_4 <= terms[1][5];
    d_4 <= terms[1][3];
    g_4 <= terms[1][1];
  end

  // ==========================================================================
  // Both ends of the segment
  // ==========================================================================
  // The end point is eight pixels on, which is one step of the walk.
  num_t [NumEnds-1:0][NumAxes-1:0] num_5;
  den_t [NumEnds-1:0]              den_5;
  logic [NumEnds-1:0]              low_w_5;

  always_ff @(posedge clk) begin
    num_5[0][0] <= x_4;
    num_5[0][1] <= y_4;
    den_5[0]    <= w_4;
    num_5[1][0] <= x_4 + (num_t'(a_4) <<< 3);
    num_5[1][1] <= y_4 + (num_t'(d_4) <<< 3);
    den_5[1]    <= w_4 + (den_t'(g_4) <<< 3);
  end

  always_comb begin
    for (int e = 0; e < NumEnds; e++) begin
      low_w_5[e] = den_5[e] < $signed(PROBE_DEN_W'(1) << W_MIN_LOG2);
    end
  end

  assign out_num   = num_5;
  assign out_den   = den_5;
  assign out_low_w = low_w_5;

endmodule
