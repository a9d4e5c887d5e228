// ============================================================================
// pa_mesh_lane.sv : exact mesh numerator walk of the four lanes
// ============================================================================

module pa_mesh_lane
  import pa_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   mesh_en,
    input  logic        [  CELL_W-1:0]             cell_w,
    input  logic        [        12:0]             n,
    input  logic                                   valid,
    input  logic                                   prologue,
    input  logic                                   last,
    input  logic        [         5:0][29:0]       step_data,
    output logic                                   step_pop,
    input  logic        [         5:0][29:0]       start_data,
    output logic                                   start_pop,
    output logic signed [QUAD_PIX-1:0][ 5:0][19:0] mesh_q,
    output logic        [QUAD_PIX-1:0][ 5:0][11:0] mesh_r
);

  // Lane k holds M / N of pixel x0 + k as quotient and remainder. Each quad
  // adds the four steps to pixel x0 + k + 4, a of them in the current cell
  // and 4 - a in the next one. The last quad of a line (and the prologue
  // before the first line) loads the start of the next line instead. The
  // walk values appear on mesh_q and mesh_r 4 clocks after valid.
  localparam int unsigned NumAxes = 2 * NUM_CH;

  typedef logic signed [19:0] quot_t;
  typedef logic [14:0] wide_rem_t;

  function automatic quot_t record_q(logic [17:0] quotient);
    return quot_t'($signed(quotient));
  endfunction

  // ==========================================================================
  // Cell position
  // ==========================================================================
  logic [NumAxes-1:0][29:0] current;
  logic [ CELL_W-1:0]       u_pos;
  logic [   CELL_W:0]       u_next;
  logic                     reload;
  logic                     cell_cross;

  assign reload     = valid && mesh_en && (prologue || last);
  assign u_next     = {1'b0, u_pos} + (CELL_W + 1)'(4);
  assign cell_cross = valid && mesh_en && !reload && (u_next >= {1'b0, cell_w});
  assign step_pop   = reload || cell_cross;
  assign start_pop  = reload;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      u_pos <= '0;
    end else if (reload) begin
      u_pos <= '0;
    end else if (valid && mesh_en) begin
      u_pos <= cell_cross ? CELL_W'(u_next - {1'b0, cell_w}) : CELL_W'(u_next);
    end
  end

  always_ff @(posedge clk) begin
    if (step_pop) begin
      current <= step_data;
    end
  end

  // ==========================================================================
  // Step weights
  // ==========================================================================
  logic [QUAD_PIX-1:0][ 2:0] alpha_1;
  logic [QUAD_PIX-1:0][ 2:0] beta_1;
  logic [ NumAxes-1:0][29:0] base_1;
  logic [ NumAxes-1:0][29:0] current_1;
  logic [ NumAxes-1:0][29:0] head_1;
  logic                      valid_1;
  logic                      load_1;
  logic                      prologue_1;

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      logic signed [CELL_W+1:0] left;
      left = $signed({2'b00, cell_w}) - $signed({2'b00, u_pos}) - (CELL_W + 2)'(k);
      if (prologue || last) begin
        alpha_1[k] <= '0;
        beta_1[k]  <= 3'(k);
      end else if (left >= 4) begin
        alpha_1[k] <= 3'd4;
        beta_1[k]  <= '0;
      end else if (left <= 0) begin
        alpha_1[k] <= '0;
        beta_1[k]  <= 3'd4;
      end else begin
        alpha_1[k] <= 3'(left);
        beta_1[k]  <= 3'(4 - left);
      end
    end
    base_1     <= (prologue || last) ? start_data : '0;
    current_1  <= current;
    head_1     <= step_data;
    load_1     <= prologue || last;
    prologue_1 <= prologue;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= valid;
    end
  end

  // ==========================================================================
  // Weighted step sums
  // ==========================================================================
  quot_t     [QUAD_PIX-1:0][NumAxes-1:0] sum_q_2;
  wide_rem_t [QUAD_PIX-1:0][NumAxes-1:0] sum_r_2;
  logic                                  valid_2;
  logic                                  load_2;
  logic                                  prologue_2;

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      for (int a = 0; a < NumAxes; a++) begin
        sum_q_2[k][a] <= record_q(
            base_1[a][29:12]
        ) + record_q(
            current_1[a][29:12]
        ) * $signed(
            {1'b0, alpha_1[k]}
        ) + record_q(
            head_1[a][29:12]
        ) * $signed(
            {1'b0, beta_1[k]}
        );
        sum_r_2[k][a] <= wide_rem_t'(base_1[a][11:0])
            + wide_rem_t'(current_1[a][11:0]) * wide_rem_t'(alpha_1[k])
            + wide_rem_t'(head_1[a][11:0]) * wide_rem_t'(beta_1[k]);
      end
    end
    load_2     <= load_1;
    prologue_2 <= prologue_1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  // ==========================================================================
  // Remainder normalization
  // ==========================================================================
  // The sum of the base and four steps stays below 5N.
  quot_t     [QUAD_PIX-1:0][NumAxes-1:0]       step_q_3;
  logic      [QUAD_PIX-1:0][NumAxes-1:0][11:0] step_r_3;
  logic                                        valid_3;
  logic                                        load_3;
  logic                                        prologue_3;
  wide_rem_t [         4:1]                    n_multiple;

  always_ff @(posedge clk) begin
    n_multiple[1] <= wide_rem_t'(n);
    n_multiple[2] <= wide_rem_t'(n) << 1;
    n_multiple[3] <= wide_rem_t'(n) + (wide_rem_t'(n) << 1);
    n_multiple[4] <= wide_rem_t'(n) << 2;
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      for (int a = 0; a < NumAxes; a++) begin
        logic [ 2:0] whole;
        logic [11:0] reduced;
        whole   = '0;
        reduced = 12'(sum_r_2[k][a]);
        for (int m = 4; m >= 1; m--) begin
          if (whole == 3'd0 && sum_r_2[k][a] >= n_multiple[m]) begin
            whole   = 3'(m);
            reduced = 12'(sum_r_2[k][a] - n_multiple[m]);
          end
        end
        step_q_3[k][a] <= sum_q_2[k][a] + quot_t'(whole);
        step_r_3[k][a] <= reduced;
      end
    end
    load_3     <= load_2;
    prologue_3 <= prologue_2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2;
    end
  end

  // ==========================================================================
  // Lane accumulators
  // ==========================================================================
  quot_t [QUAD_PIX-1:0][NumAxes-1:0]       acc_q;
  logic  [QUAD_PIX-1:0][NumAxes-1:0][11:0] acc_r;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_q <= '0;
      acc_r <= '0;
    end else if (valid_3) begin
      for (int k = 0; k < QUAD_PIX; k++) begin
        for (int a = 0; a < NumAxes; a++) begin
          logic [12:0] total;
          total = {1'b0, acc_r[k][a]} + {1'b0, step_r_3[k][a]};
          if (load_3) begin
            acc_q[k][a] <= step_q_3[k][a];
            acc_r[k][a] <= step_r_3[k][a];
          end else if (total >= n) begin
            acc_q[k][a] <= acc_q[k][a] + step_q_3[k][a] + 1'b1;
            acc_r[k][a] <= 12'(total - n);
          end else begin
            acc_q[k][a] <= acc_q[k][a] + step_q_3[k][a];
            acc_r[k][a] <= 12'(total);
          end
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
