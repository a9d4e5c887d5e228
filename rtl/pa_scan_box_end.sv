// ============================================================================
// pa_scan_box_end.sv : projected position of one segment end
// ============================================================================

module pa_scan_box_end #(
    localparam int unsigned ScaledW = 21,
    localparam int unsigned RecipW  = 18,
    localparam int unsigned ProdW   = ScaledW + RecipW + 1
) (
    input  logic                   clk,
    input  logic [ 1:0][     47:0] in_num,
    input  logic [47:0]            in_den,
    output logic [ 1:0][ProdW-1:0] out_prod
);

  // ==========================================================================
  // Stages
  // ==========================================================================
  localparam int unsigned StageEnd = 5;
  localparam int unsigned RecipLat = 7;
  localparam int unsigned StageRecip = StageEnd + RecipLat;

  localparam int unsigned FracShift = 20;
  localparam int unsigned NumAxes = 2;

  localparam logic signed [ScaledW-1:0] ScaledMax = {1'b0, {(ScaledW - 1) {1'b1}}};
  localparam logic signed [ScaledW-1:0] ScaledMin = {1'b1, {(ScaledW - 1) {1'b0}}};

  typedef logic signed [47:0] num_t;

  // ==========================================================================
  // Reciprocal
  // ==========================================================================
  logic [        5:0] exponent_12;
  // Bits below the 18-bit reciprocal are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [       23:0] recip_12;
  // verilator lint_on UNUSEDSIGNAL
  num_t [NumAxes-1:0] num_d       [StageEnd+1:StageRecip];

  pa_recip u_recip (
      .clk     (clk),
      .w       (in_den),
      .exponent(exponent_12),
      .recip   (recip_12)
  );

  always_ff @(posedge clk) begin
    num_d[StageEnd+1] <= in_num;
    for (int s = StageEnd + 2; s <= StageRecip; s++) begin
      num_d[s] <= num_d[s-1];
    end
  end

  // ==========================================================================
  // Coarse division
  // ==========================================================================
  // The numerator is scaled to 16 times the position times the mantissa of
  // W, saturated, and multiplied by an 18-bit reciprocal of the mantissa.
  // The error stays below 0.4 pixel for positions inside the saturation.
  logic signed [ScaledW-1:0] scaled_13[NumAxes];
  logic        [ RecipW-1:0] recip_13;

  always_ff @(posedge clk) begin
    logic [5:0] shift;
    shift = exponent_12 - 6'(FracShift);
    recip_13 <= recip_12[23-:RecipW];
    for (int a = 0; a < NumAxes; a++) begin
      num_t value;
      value = num_d[StageRecip][a] >>> shift;
      if (value > 48'(ScaledMax)) begin
        scaled_13[a] <= ScaledMax;
      end else if (value < 48'(ScaledMin)) begin
        scaled_13[a] <= ScaledMin;
      end else begin
        scaled_13[a] <= ScaledW'(value);
      end
    end
  end

  logic signed [ProdW-1:0] prod_14[NumAxes];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAxes; a++) begin
      prod_14[a] <= ProdW'(scaled_13[a] * $signed({1'b0, recip_13}));
    end
  end

  always_comb begin
    for (int a = 0; a < NumAxes; a++) begin
      out_prod[a] = prod_14[a];
    end
  end

endmodule
