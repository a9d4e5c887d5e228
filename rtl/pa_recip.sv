// ============================================================================
// pa_recip.sv : table-and-Newton reciprocal of the perspective term
// ============================================================================

module pa_recip
  import pa_pkg::*;
(
    input  logic                   clk,
    input  logic [  DIV_DEN_W-1:0] w,
    output logic [RECIP_EXP_W-1:0] exponent,
    output logic [    RECIP_W-1:0] recip
);

  // recip / 2^23 approximates 2^exponent / w from below, with a relative
  // error under 2^-19, where exponent is the position of the leading one.
  localparam int unsigned Latency = 7;
  localparam int unsigned SeedW = 12;
  localparam int unsigned IndexW = 9;
  localparam int unsigned ProdW = RECIP_W + SeedW;
  localparam int unsigned ErrorW = 18;
  localparam int unsigned CorrW = 30;
  localparam int unsigned CorrShift = 12;
  localparam int unsigned MantLow = DIV_DEN_W - RECIP_W;
  localparam int unsigned IndexLow = DIV_DEN_W - 1 - IndexW;

  logic        [RECIP_EXP_W-1:0] exponent_d[Latency];
  logic        [  DIV_DEN_W-1:0] w_1;
  // Bits below the 24-bit mantissa are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic        [  DIV_DEN_W-1:0] norm_2;
  // verilator lint_on UNUSEDSIGNAL
  logic        [      SeedW-1:0] seed_3;
  logic        [      SeedW-1:0] seed_4;
  logic        [      SeedW-1:0] seed_5;
  logic        [      SeedW-1:0] seed_6;
  logic        [    RECIP_W-1:0] mant_3;
  logic        [      ProdW-1:0] prod_4;
  logic signed [     ErrorW-1:0] error_5;
  logic signed [      CorrW-1:0] corr_6;
  logic        [      SeedW-1:0] rom_value;
  logic        [RECIP_EXP_W-1:0] lead;

  // ==========================================================================
  // Leading one
  // ==========================================================================
  always_comb begin
    lead = '0;
    for (int k = 0; k < DIV_DEN_W; k++) begin
      if (w[k]) begin
        lead = RECIP_EXP_W'(k);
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
    norm_2 <= w_1 << (RECIP_EXP_W'(DIV_DEN_W - 1) - exponent_d[0]);
  end

  pa_recip_rom u_rom (
      .index(norm_2[DIV_DEN_W-2:IndexLow]),
      .value(rom_value)
  );

  always_ff @(posedge clk) begin
    seed_3 <= rom_value;
    mant_3 <= norm_2[DIV_DEN_W-1:MantLow];
  end

  // ==========================================================================
  // Newton step
  // ==========================================================================
  always_ff @(posedge clk) begin
    prod_4 <= mant_3 * seed_3;
    seed_4 <= seed_3;
    error_5 <= ErrorW'(($signed(
        {2'b01, (ProdW - 1)'(0)}
    ) - $signed(
        {2'b00, prod_4}
    )) >>> CorrShift);
    seed_5 <= seed_4;
    corr_6 <= $signed({1'b0, seed_5}) * error_5;
    seed_6 <= seed_5;
    recip <= {1'b0, seed_6, (RECIP_W - 1 - SeedW)'(0)} + RECIP_W'(corr_6 >>> CorrShift);
  end

  assign exponent = exponent_d[Latency-1];

endmodule
