// ============================================================================
// pa_persp_div.sv : exact floor of 2^22 NX / W
// ============================================================================

module pa_persp_div
  import pa_pkg::*;
(
    input  logic                          clk,
    input  logic signed [      NUM_W-1:0] nx,
    input  logic        [  DIV_DEN_W-1:0] w,
    input  logic        [RECIP_EXP_W-1:0] exponent,
    input  logic        [    RECIP_W-1:0] recip,
    input  logic        [     AREA_W-1:0] n,
    output logic signed [ DIV_QUOT_W-1:0] quotient,
    output logic                          coarse
);

  // Two quotient steps through the same reciprocal, then a final step of at
  // most two from the remainder. coarse marks a quotient far enough outside
  // N x [-2^18, 2^19) that the coordinate is out of range whatever the mesh.

  // ==========================================================================
  // Step widths
  // ==========================================================================
  localparam int unsigned QuotShift = 22;
  localparam int unsigned CoarseDrop = 12;
  localparam int unsigned RecipFrac = RECIP_W - 1;
  localparam int unsigned BoundHighLog2 = 19;
  localparam int unsigned BoundLowLog2 = 18;

  localparam int unsigned ZW = 34;
  localparam int unsigned ZrW = ZW + RECIP_W;
  localparam int unsigned Q0W = ZrW - RecipFrac;
  localparam int unsigned QhW = DIV_QUOT_W - CoarseDrop;
  localparam int unsigned QhwW = QhW + DIV_DEN_W;
  localparam int unsigned R0pW = 51;
  localparam int unsigned R0Shift = QuotShift - CoarseDrop;
  localparam int unsigned Z1W = 18;
  localparam int unsigned Z1rW = Z1W + RECIP_W;
  localparam int unsigned Q1W = Z1rW - RecipFrac;
  localparam int unsigned Q1wW = Q1W + DIV_DEN_W;
  localparam int unsigned R1W = R0pW + 1;
  localparam int unsigned QsW = DIV_QUOT_W + 1;
  localparam int unsigned StepW = 3;

  // ==========================================================================
  // Operand delays
  // ==========================================================================
  logic signed [NUM_W-1:0] nx_d[6];
  logic [DIV_DEN_W-1:0] w_d[14];
  logic [RECIP_EXP_W-1:0] exponent_d[7];
  logic [RECIP_W-1:0] recip_d[8];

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
  logic signed [NUM_W-1:0] z_full;
  logic signed [   ZW-1:0] z_1;
  logic                    sat_1;

  assign z_full = nx >>> (exponent - RECIP_EXP_W'(QuotShift));

  always_ff @(posedge clk) begin
    z_1   <= z_full[ZW-1:0];
    sat_1 <= (z_full[NUM_W-1:ZW-1] != {(NUM_W - ZW + 1) {z_full[ZW-1]}});
  end

  logic [ZrW-1:0] zr_3;
  logic           sat_2;
  logic           sat_3;

  pa_mult #(
      .A_W     (ZW),
      .B_W     (RECIP_W),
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
  logic signed [Q0W-1:0] q0;
  logic signed [Q0W-1:0] upper_bound;
  logic signed [Q0W-1:0] lower_bound;
  logic signed [QhW-1:0] qh_4;
  logic                  coarse_4;

  assign q0          = Q0W'($signed(zr_3) >>> RecipFrac);
  assign upper_bound = $signed(Q0W'({n, BoundHighLog2'(0)}));
  assign lower_bound = -$signed(Q0W'({n, BoundLowLog2'(0)}));

  always_ff @(posedge clk) begin
    qh_4     <= q0[DIV_QUOT_W-1:CoarseDrop];
    coarse_4 <= sat_3 || (q0 >= upper_bound) || (q0 < lower_bound);
  end

  // Only the low bits of the remainder products are exact and needed.
  // verilator lint_off UNUSEDSIGNAL
  logic [QhwW-1:0] qhw_6;
  // verilator lint_on UNUSEDSIGNAL
  logic [ QhW-1:0] qh_5;
  logic [ QhW-1:0] qh_6;
  logic            coarse_d[5:14];

  pa_mult #(
      .A_W     (QhW),
      .B_W     (DIV_DEN_W),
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
  logic signed [R0pW-1:0] r0p_7;
  logic signed [R0pW-1:0] r0p_d[8:13];
  logic signed [QhW-1:0] qh_d[7:13];
  // verilator lint_off UNUSEDSIGNAL
  logic signed [R0pW-1:0] z1_full;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [Z1W-1:0] z1_8;

  always_ff @(posedge clk) begin
    r0p_7    <= R0pW'({nx_d[5], R0Shift'(0)}) - R0pW'(qhw_6);
    qh_d[7]  <= qh_6;
    r0p_d[8] <= r0p_7;
    for (int k = 8; k <= 13; k++) begin
      qh_d[k] <= qh_d[k-1];
    end
    for (int k = 9; k <= 13; k++) begin
      r0p_d[k] <= r0p_d[k-1];
    end
  end

  assign z1_full = r0p_7 >>> (exponent_d[6] - RECIP_EXP_W'(CoarseDrop));

  always_ff @(posedge clk) begin
    z1_8 <= z1_full[Z1W-1:0];
  end

  logic        [Z1rW-1:0] z1r_10;
  logic signed [ Q1W-1:0] q1_11;

  pa_mult #(
      .A_W     (Z1W),
      .B_W     (RECIP_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_z1r (
      .clk(clk),
      .a  (z1_8),
      .b  (recip_d[7]),
      .p  (z1r_10)
  );

  always_ff @(posedge clk) begin
    q1_11 <= Q1W'($signed(z1r_10) >>> RecipFrac);
  end

  // verilator lint_off UNUSEDSIGNAL
  logic        [Q1wW-1:0] q1w_13;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ Q1W-1:0] q1_12;
  logic signed [ Q1W-1:0] q1_13;

  pa_mult #(
      .A_W     (Q1W),
      .B_W     (DIV_DEN_W),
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
  logic signed [  R1W-1:0] r1_14;
  logic signed [  QsW-1:0] qs_14;
  logic signed [  R1W-1:0] w_s;
  logic signed [  R1W-1:0] w2_s;
  logic signed [StepW-1:0] step;

  always_ff @(posedge clk) begin
    r1_14 <= R1W'({r0p_d[13], CoarseDrop'(0)}) - R1W'(q1w_13);
    qs_14 <= QsW'({qh_d[13], CoarseDrop'(0)}) + QsW'(q1_13);
  end

  assign w_s  = $signed(R1W'(w_d[13]));
  assign w2_s = $signed(R1W'({w_d[13], 1'b0}));

  always_comb begin
    if (r1_14 < -w_s) begin
      step = -StepW'(2);
    end else if (r1_14 < 0) begin
      step = -StepW'(1);
    end else if (r1_14 >= w2_s) begin
      step = StepW'(2);
    end else if (r1_14 >= w_s) begin
      step = StepW'(1);
    end else begin
      step = '0;
    end
  end

  // The step is registered before the add, because the remainder compares
  // and the quotient add do not fit one clock together.
  logic signed [  QsW-1:0] qs_15;
  logic signed [StepW-1:0] step_15;
  logic                    coarse_15;

  always_ff @(posedge clk) begin
    qs_15     <= qs_14;
    step_15   <= step;
    coarse_15 <= coarse_d[14];
  end

  always_ff @(posedge clk) begin
    quotient <= DIV_QUOT_W'(qs_15 + QsW'(step_15));
    coarse   <= coarse_15;
  end

endmodule
