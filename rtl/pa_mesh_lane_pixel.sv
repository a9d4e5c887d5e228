// ============================================================================
// pa_mesh_lane_pixel.sv : mesh numerator walk of one quad pixel
// ============================================================================

module pa_mesh_lane_pixel
  import pa_pkg::*;
#(
    localparam int unsigned STEPS_MAX  = 4,
    localparam int unsigned WEIGHT_W   = $clog2(STEPS_MAX + 1),
    localparam int unsigned MULTIPLE_W = AREA_W + 2
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clear,
    input  logic                                        mesh_en,
    input  logic        [   AREA_W-1:0]                 n,
    input  logic        [ WEIGHT_W-1:0]                 alpha_1,
    input  logic        [ WEIGHT_W-1:0]                 beta_1,
    input  logic        [MESH_AXES-1:0][MESH_REC_W-1:0] base_1,
    input  logic        [MESH_AXES-1:0][MESH_REC_W-1:0] current_1,
    input  logic        [MESH_AXES-1:0][MESH_REC_W-1:0] head_1,
    input  logic        [  STEPS_MAX:1][MULTIPLE_W-1:0] n_multiple,
    input  logic                                        valid_3,
    input  logic                                        load_3,
    input  logic                                        prologue_3,
    output logic signed [MESH_AXES-1:0][  MESH_Q_W-1:0] mesh_q,
    output logic        [MESH_AXES-1:0][AREA_REM_W-1:0] mesh_r
);

  // The lane holds M / N of its pixel as quotient and remainder.
  localparam int unsigned NumAxes = MESH_AXES;

  typedef logic signed [MESH_Q_W-1:0] quot_t;
  typedef logic [MULTIPLE_W-1:0] wide_rem_t;
  typedef logic [AREA_REM_W-1:0] rem_t;

  function automatic quot_t record_q(logic [MESH_REC_Q_W-1:0] quotient);
    return quot_t'($signed(quotient));
  endfunction

  // ==========================================================================
  // Weighted step sums
  // ==========================================================================
  quot_t     [NumAxes-1:0] sum_q_2;
  wide_rem_t [NumAxes-1:0] sum_r_2;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAxes; a++) begin
      sum_q_2[a] <= record_q(
          base_1[a][MESH_REC_W-1:AREA_REM_W]
      ) + record_q(
          current_1[a][MESH_REC_W-1:AREA_REM_W]
      ) * $signed(
          {1'b0, alpha_1}
      ) + record_q(
          head_1[a][MESH_REC_W-1:AREA_REM_W]
      ) * $signed(
          {1'b0, beta_1}
      );
      sum_r_2[a] <= wide_rem_t'(base_1[a][AREA_REM_W-1:0])
          + wide_rem_t'(current_1[a][AREA_REM_W-1:0]) * wide_rem_t'(alpha_1)
          + wide_rem_t'(head_1[a][AREA_REM_W-1:0]) * wide_rem_t'(beta_1);
    end
  end

  // ==========================================================================
  // Remainder normalization
  // ==========================================================================
  // The sum of the base and four steps stays below 5N.
  quot_t [NumAxes-1:0] step_q_3;
  rem_t  [NumAxes-1:0] step_r_3;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAxes; a++) begin
      logic [WEIGHT_W-1:0] whole;
      rem_t                reduced;
      whole   = '0;
      reduced = rem_t'(sum_r_2[a]);
      for (int m = STEPS_MAX; m >= 1; m--) begin
        if (whole == '0 && sum_r_2[a] >= n_multiple[m]) begin
          whole   = WEIGHT_W'(m);
          reduced = rem_t'(sum_r_2[a] - n_multiple[m]);
        end
      end
      step_q_3[a] <= sum_q_2[a] + quot_t'(whole);
      step_r_3[a] <= reduced;
    end
  end

  // ==========================================================================
  // Lane accumulator
  // ==========================================================================
  quot_t [NumAxes-1:0] acc_q;
  rem_t  [NumAxes-1:0] acc_r;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_q <= '0;
      acc_r <= '0;
    end else if (valid_3) begin
      for (int a = 0; a < NumAxes; a++) begin
        logic [AREA_REM_W:0] total;
        total = {1'b0, acc_r[a]} + {1'b0, step_r_3[a]};
        if (load_3) begin
          acc_q[a] <= step_q_3[a];
          acc_r[a] <= step_r_3[a];
        end else if (total >= n) begin
          acc_q[a] <= acc_q[a] + step_q_3[a] + 1'b1;
          acc_r[a] <= rem_t'(total - n);
        end else begin
          acc_q[a] <= acc_q[a] + step_q_3[a];
          acc_r[a] <= rem_t'(total);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mesh_q <= '0;
      mesh_r <= '0;
    end else if (valid_3 && !prologue_3) begin
      mesh_q <= mesh_en ? acc_q : '0;
      mesh_r <= mesh_en ? acc_r : '0;
    end
  end

endmodule
