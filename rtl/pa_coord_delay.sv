// ============================================================================
// pa_coord_delay.sv : quad operand delays around the perspective divide
// ============================================================================

module pa_coord_delay
  import pa_pkg::*;
#(
    parameter int unsigned W_DELAY      = 7,
    parameter int unsigned NX_DELAY     = 5,
    parameter int unsigned LOW_W_DELAY  = 29,
    parameter int unsigned COARSE_DELAY = 6
) (
    input  logic                                  clk,
    input  logic                                  recip_w,
    input  logic                                  recip_nx,
    input  logic               [            12:0] n,
    input  logic signed        [QUAD_PIX-1:0][48:0] w_4,
    input  logic signed        [QUAD_PIX-1:0][56:0] nx_6,
    input  logic signed        [QUAD_PIX-1:0][56:0] ny_6,
    output logic               [QUAD_PIX-1:0][47:0] w_recip,
    output logic               [QUAD_PIX-1:0][47:0] w_div,
    output logic signed        [QUAD_PIX-1:0][56:0] nx_div,
    output logic signed        [QUAD_PIX-1:0][56:0] ny_div,
    input  logic               [QUAD_PIX-1:0][ 1:0] coarse,
    output logic               [QUAD_PIX-1:0]       low_w_split,
    output logic               [QUAD_PIX-1:0][ 1:0] coarse_split
);

  typedef logic signed [48:0] w_t;
  typedef logic signed [56:0] nx_t;

  // ==========================================================================
  // Reciprocal of N on lane 0
  // ==========================================================================
  // The first issue of a frame computes ceil(2^33 / N) through lane 0 of
  // the divider as floor(2^22 NX / W) with W = N 2^35 and
  // NX = (2^33 + N - 1) 2^13.
  w_t   [QUAD_PIX-1:0] w_sel;
  nx_t  [QUAD_PIX-1:0] nx_sel;
  logic [QUAD_PIX-1:0] low_w_4;

  always_comb begin
    w_sel  = w_4;
    nx_sel = nx_6;
    if (recip_w) begin
      w_sel[0] = 49'({n, 35'd0});
    end
    if (recip_nx) begin
      nx_sel[0] = 57'({(34'(1) << 33) + 34'(n) - 34'd1, 13'd0});
    end
    for (int k = 0; k < QUAD_PIX; k++) begin
      low_w_4[k] = w_sel[k] < $signed(49'(1) << W_MIN_LOG2);
    end
  end

  // ==========================================================================
  // Delay lines
  // ==========================================================================
  logic [47:0]         w_delay     [QUAD_PIX] [W_DELAY];
  nx_t                 nx_delay    [QUAD_PIX] [NX_DELAY];
  nx_t                 ny_delay    [QUAD_PIX] [NX_DELAY];
  logic [QUAD_PIX-1:0] low_w_delay [LOW_W_DELAY];
  logic [QUAD_PIX-1:0][1:0] coarse_delay[COARSE_DELAY];

  always_ff @(posedge clk) begin
    low_w_delay[0] <= low_w_4;
    for (int s = 1; s < LOW_W_DELAY; s++) begin
      low_w_delay[s] <= low_w_delay[s-1];
    end
    coarse_delay[0] <= coarse;
    for (int s = 1; s < COARSE_DELAY; s++) begin
      coarse_delay[s] <= coarse_delay[s-1];
    end
    for (int k = 0; k < QUAD_PIX; k++) begin
      w_delay[k][0]  <= w_sel[k][47:0];
      nx_delay[k][0] <= nx_sel[k];
      ny_delay[k][0] <= ny_6[k];
      for (int s = 1; s < W_DELAY; s++) begin
        w_delay[k][s] <= w_delay[k][s-1];
      end
      for (int s = 1; s < NX_DELAY; s++) begin
        nx_delay[k][s] <= nx_delay[k][s-1];
        ny_delay[k][s] <= ny_delay[k][s-1];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      w_recip[k] = w_sel[k][47:0];
      w_div[k]   = w_delay[k][W_DELAY-1];
      nx_div[k]  = nx_delay[k][NX_DELAY-1];
      ny_div[k]  = ny_delay[k][NX_DELAY-1];
    end
  end

  assign low_w_split  = low_w_delay[LOW_W_DELAY-1];
  assign coarse_split = coarse_delay[COARSE_DELAY-1];

endmodule
