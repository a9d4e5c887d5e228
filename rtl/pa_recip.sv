// ============================================================================
// pa_recip.sv : table-and-Newton reciprocal of the perspective term
// ============================================================================

module pa_recip (
    input  logic        clk,
    input  logic [47:0] w,
    output logic [ 5:0] exponent,
    output logic [23:0] recip
);

  // recip / 2^23 approximates 2^exponent / w from below, with a relative
  // error under 2^-19, where exponent is the position of the leading one.
  localparam int unsigned Latency = 7;

  logic [5:0] exponent_d[Latency];
  logic [47:0] w_1;
  // Bits below the 24-bit mantissa are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [47:0] norm_2;
  // verilator lint_on UNUSEDSIGNAL
  logic [11:0] seed_3;
  logic [11:0] seed_4;
  logic [11:0] seed_5;
  logic [11:0] seed_6;
  logic [23:0] mant_3;
  logic [35:0] prod_4;
  logic signed [17:0] error_5;
  logic signed [29:0] corr_6;
  logic [11:0] rom_value;
  logic [5:0] lead;

  // ==========================================================================
  // Leading one
  // ==========================================================================
  always_comb begin
    lead = '0;
    for (int k = 0; k < 48; k++) begin
      if (w[k]) begin
        lead = 6'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    exponent_d[0] <= lead;
    w_1           <= w;
    for (int k = 1; k < Latency; k++) begin
      exponent_d[k] <= exponent_d[k-1];
    end
  end

  // ==========================================================================
  // Normalize and seed
  // ==========================================================================
  always_ff @(posedge clk) begin
    norm_2 <= w_1 << (6'd47 - exponent_d[0]);
  end

  pa_recip_rom u_rom (
      .index(norm_2[46:38]),
      .value(rom_value)
  );

  always_ff @(posedge clk) begin
    seed_3 <= rom_value;
    mant_3 <= norm_2[47:24];
  end

  // ==========================================================================
  // Newton step
  // ==========================================================================
  always_ff @(posedge clk) begin
    prod_4  <= mant_3 * seed_3;
    seed_4  <= seed_3;
    error_5 <= 18'(($signed({2'b01, 35'd0}) - $signed({2'b00, prod_4})) >>> 12);
    seed_5  <= seed_4;
    corr_6  <= $signed({1'b0, seed_5}) * error_5;
    seed_6  <= seed_5;
    recip   <= {1'b0, seed_6, 11'd0} + 24'(corr_6 >>> 12);
  end

  assign exponent = exponent_d[Latency-1];

endmodule
