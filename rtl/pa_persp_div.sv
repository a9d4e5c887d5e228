// ============================================================================
// pa_persp_div.sv : exact floor of 2^22 NX / W
// ============================================================================

module pa_persp_div (
    input  logic               clk,
    input  logic signed [56:0] nx,
    input  logic        [47:0] w,
    input  logic        [ 5:0] exponent,
    input  logic        [23:0] recip,
    input  logic        [12:0] n,
    output logic signed [31:0] quotient,
    output logic               coarse
);

  // Two quotient steps through the same reciprocal, then a final step of at
  // most two from the remainder. coarse marks a quotient far enough outside
  // N x [-2^18, 2^19) that the coordinate is out of range whatever the mesh.

  // ==========================================================================
  // Operand delays
  // ==========================================================================
  logic signed [56:0] nx_d[6];
  logic [47:0] w_d[14];
  logic [5:0] exponent_d[7];
  logic [23:0] recip_d[8];

  always_ff @(posedge clk) begin
    nx_d[0]       <= nx;
    w_d[0]        <= w;
    exponent_d[0] <= exponent;
    recip_d[0]    <= recip;
    for (int k = 1; k < 6; k++) begin
      nx_d[k] <= nx_d[k-1];
    end
    for (int k = 1; k < 14; k++) begin
      w_d[k] <= w_d[k-1];
    end
    for (int k = 1; k < 7; k++) begin
      exponent_d[k] <= exponent_d[k-1];
    end
    for (int k = 1; k < 8; k++) begin
      recip_d[k] <= recip_d[k-1];
    end
  end

  // ==========================================================================
  // Step 1: Z = NX 2^22 / 2^e, saturated at 34 bits
  // ==========================================================================
  logic signed [56:0] z_full;
  logic signed [33:0] z_1;
  logic               sat_1;

  assign z_full = nx >>> (exponent - 6'd22);

  always_ff @(posedge clk) begin
    z_1   <= z_full[33:0];
    sat_1 <= (z_full[56:33] != {24{z_full[33]}});
  end

  logic [57:0] zr_3;
  logic        sat_2;
  logic        sat_3;

  pa_mult #(
      .A_W     (34),
      .B_W     (24),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_zr (
      .clk(clk),
      .a  (z_1),
      .b  (recip_d[0]),
      .p  (zr_3)
  );

  always_ff @(posedge clk) begin
    sat_2 <= sat_1;
    sat_3 <= sat_2;
  end

  // ==========================================================================
  // Step 1: coarse quotient, low 12 bits dropped
  // ==========================================================================
  logic signed [34:0] q0;
  logic signed [34:0] upper_bound;
  logic signed [34:0] lower_bound;
  logic signed [19:0] qh_4;
  logic               coarse_4;

  assign q0          = 35'($signed(zr_3) >>> 23);
  assign upper_bound = $signed({3'b000, n, 19'd0});
  assign lower_bound = -$signed({4'b0000, n, 18'd0});

  always_ff @(posedge clk) begin
    qh_4     <= q0[31:12];
    coarse_4 <= sat_3 || (q0 >= upper_bound) || (q0 < lower_bound);
  end

  // Only the low bits of the remainder products are exact and needed.
  // verilator lint_off UNUSEDSIGNAL
  logic [67:0] qhw_6;
  // verilator lint_on UNUSEDSIGNAL
  logic [19:0] qh_5;
  logic [19:0] qh_6;
  logic        coarse_d[5:14];

  pa_mult #(
      .A_W     (20),
      .B_W     (48),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_qhw (
      .clk(clk),
      .a  (qh_4),
      .b  (w_d[3]),
      .p  (qhw_6)
  );

  always_ff @(posedge clk) begin
    qh_5        <= qh_4;
    qh_6        <= qh_5;
    coarse_d[5] <= coarse_4;
    for (int k = 6; k <= 14; k++) begin
      coarse_d[k] <= coarse_d[k-1];
    end
  end

  // ==========================================================================
  // Step 2: remainder of the coarse quotient and its own quotient
  // ==========================================================================
  // r0 = 2^12 r0p. Only its low 51 bits are kept, which is exact because
  // |r0p| stays below 2W.
  logic signed [50:0] r0p_7;
  logic signed [50:0] r0p_d[8:13];
  logic signed [19:0] qh_d[7:13];
  // verilator lint_off UNUSEDSIGNAL
  logic signed [50:0] z1_full;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [17:0] z1_8;

  always_ff @(posedge clk) begin
    r0p_7    <= 51'({nx_d[5], 10'd0}) - 51'(qhw_6);
    qh_d[7]  <= qh_6;
    r0p_d[8] <= r0p_7;
    for (int k = 8; k <= 13; k++) begin
      qh_d[k] <= qh_d[k-1];
    end
    for (int k = 9; k <= 13; k++) begin
      r0p_d[k] <= r0p_d[k-1];
    end
  end

  assign z1_full = r0p_7 >>> (exponent_d[6] - 6'd12);

  always_ff @(posedge clk) begin
    z1_8 <= z1_full[17:0];
  end

  logic [41:0] z1r_10;
  logic signed [18:0] q1_11;

  pa_mult #(
      .A_W     (18),
      .B_W     (24),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_z1r (
      .clk(clk),
      .a  (z1_8),
      .b  (recip_d[7]),
      .p  (z1r_10)
  );

  always_ff @(posedge clk) begin
    q1_11 <= 19'($signed(z1r_10) >>> 23);
  end

  // verilator lint_off UNUSEDSIGNAL
  logic [66:0] q1w_13;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [18:0] q1_12;
  logic signed [18:0] q1_13;

  pa_mult #(
      .A_W     (19),
      .B_W     (48),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_q1w (
      .clk(clk),
      .a  (q1_11),
      .b  (w_d[10]),
      .p  (q1w_13)
  );

  always_ff @(posedge clk) begin
    q1_12 <= q1_11;
    q1_13 <= q1_12;
  end

  // ==========================================================================
  // Final step from the remainder
  // ==========================================================================
  logic signed [51:0] r1_14;
  logic signed [32:0] qs_14;
  logic signed [51:0] w_s;
  logic signed [51:0] w2_s;
  logic signed [ 2:0] step;

  always_ff @(posedge clk) begin
    r1_14 <= 52'({r0p_d[13], 12'd0}) - 52'(q1w_13);
    qs_14 <= 33'({qh_d[13], 12'd0}) + 33'(q1_13);
  end

  assign w_s  = $signed({4'b0000, w_d[13]});
  assign w2_s = $signed({3'b000, w_d[13], 1'b0});

  always_comb begin
    if (r1_14 < -w_s) begin
      step = -3'sd2;
    end else if (r1_14 < 0) begin
      step = -3'sd1;
    end else if (r1_14 >= w2_s) begin
      step = 3'sd2;
    end else if (r1_14 >= w_s) begin
      step = 3'sd1;
    end else begin
      step = 3'sd0;
    end
  end

  // The step is registered before the add, because the remainder compares
  // and the quotient add do not fit one clock together.
  logic signed [32:0] qs_15;
  logic signed [ 2:0] step_15;
  logic               coarse_15;

  always_ff @(posedge clk) begin
    qs_15     <= qs_14;
    step_15   <= step;
    coarse_15 <= coarse_d[14];
  end

  always_ff @(posedge clk) begin
    quotient <= 32'(qs_15 + 33'(step_15));
    coarse   <= coarse_15;
  end

endmodule
