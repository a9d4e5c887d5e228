// ============================================================================
// pa_mesh_lane_pixel.sv : mesh numerator walk of one quad pixel
// ============================================================================

module pa_mesh_lane_pixel
  import pa_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     mesh_en,
    input  logic        [12:0]       n,
    input  logic        [ 2:0]       alpha_1,
    input  logic        [ 2:0]       beta_1,
    input  logic        [ 5:0][29:0] base_1,
    input  logic        [ 5:0][29:0] current_1,
    input  logic        [ 5:0][29:0] head_1,
    input  logic        [ 4:1][14:0] n_multiple,
    input  logic                     valid_3,
    input  logic                     load_3,
    input  logic                     prologue_3,
    output logic signed [ 5:0][19:0] mesh_q,
    output logic        [ 5:0][11:0] mesh_r
);

  // The lane holds M / N of its pixel as quotient and remainder.
  localparam int unsigned NumAxes = 2 * NUM_CH;

  typedef logic signed [19:0] quot_t;
  typedef logic [14:0] wide_rem_t;

  function automatic quot_t record_q(logic [17:0] quotient);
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
          base_1[a][29:12]
      ) + record_q(
          current_1[a][29:12]
      ) * $signed(
          {1'b0, alpha_1}
      ) + record_q(
          head_1[a][29:12]
      ) * $signed(
          {1'b0, beta_1}
      );
      sum_r_2[a] <= wide_rem_t'(base_1[a][11:0])
          + wide_rem_t'(current_1[a][11:0]) * wide_rem_t'(alpha_1)
          + wide_rem_t'(head_1[a][11:0]) * wide_rem_t'(beta_1);
    end
  end

  // ==========================================================================
  // Remainder normalization
  // ==========================================================================
  // The sum of the base and four steps stays below 5N.
  quot_t [NumAxes-1:0]       step_q_3;
  logic  [NumAxes-1:0][11:0] step_r_3;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAxes; a++) begin
      logic [ 2:0] whole;
      logic [11:0] reduced;
      whole   = '0;
      reduced = 12'(sum_r_2[a]);
      for (int m = 4; m >= 1; m--) begin
        if (whole == 3'd0 && sum_r_2[a] >= n_multiple[m]) begin
          whole   = 3'(m);
          reduced = 12'(sum_r_2[a] - n_multiple[m]);
        end
      end
      step_q_3[a] <= sum_q_2[a] + quot_t'(whole);
      step_r_3[a] <= reduced;
    end
  end

  // ==========================================================================
  // Lane accumulator
  // ==========================================================================
  quot_t [NumAxes-1:0]       acc_q;
  logic  [NumAxes-1:0][11:0] acc_r;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_q <= '0;
      acc_r <= '0;
    end else if (valid_3) begin
      for (int a = 0; a < NumAxes; a++) begin
        logic [12:0] total;
        total = {1'b0, acc_r[a]} + {1'b0, step_r_3[a]};
        if (load_3) begin
          acc_q[a] <= step_q_3[a];
          acc_r[a] <= step_r_3[a];
        end else if (total >= n) begin
          acc_q[a] <= acc_q[a] + step_q_3[a] + 1'b1;
          acc_r[a] <= 12'(total - n);
        end else begin
          acc_q[a] <= acc_q[a] + step_q_3[a];
          acc_r[a] <= 12'(total);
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
