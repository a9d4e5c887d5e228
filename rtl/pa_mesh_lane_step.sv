// ============================================================================
// pa_mesh_lane_step.sv : mesh lane row steps, starts and weights
// ============================================================================

module pa_mesh_lane_step
  import pa_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      mesh_en,
    input  logic [  CELL_W-1:0]       cell_w,
    input  logic [        12:0]       n,
    input  logic                      valid,
    input  logic                      prologue,
    input  logic                      last,
    input  logic [         5:0][29:0] step_data,
    output logic                      step_pop,
    input  logic [         5:0][29:0] start_data,
    output logic                      start_pop,
    output logic [QUAD_PIX-1:0][ 2:0] alpha_1,
    output logic [QUAD_PIX-1:0][ 2:0] beta_1,
    output logic [         5:0][29:0] base_1,
    output logic [         5:0][29:0] current_1,
    output logic [         5:0][29:0] head_1,
    output logic [         4:1][14:0] n_multiple,
    output logic                      valid_3,
    output logic                      load_3,
    output logic                      prologue_3
);

  // Each quad adds the four steps to pixel x0 + k + 4, a of them in the
  // current cell and 4 - a in the next one. The last quad of a line (and the
  // prologue before the first line) loads the start of the next line instead.
  localparam int unsigned NumAxes = 2 * NUM_CH;

  typedef logic [14:0] wide_rem_t;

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
  logic valid_1;
  logic load_1;
  logic prologue_1;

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
  // Sum and normalization stage control
  // ==========================================================================
  logic valid_2;
  logic load_2;
  logic prologue_2;

  always_ff @(posedge clk) begin
    load_2     <= load_1;
    prologue_2 <= prologue_1;
    load_3     <= load_2;
    prologue_3 <= prologue_2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
      valid_3 <= valid_2;
    end
  end

  // Multiples of N for the remainder normalization, in step with the sums
  always_ff @(posedge clk) begin
    n_multiple[1] <= wide_rem_t'(n);
    n_multiple[2] <= wide_rem_t'(n) << 1;
    n_multiple[3] <= wide_rem_t'(n) + (wide_rem_t'(n) << 1);
    n_multiple[4] <= wide_rem_t'(n) << 2;
  end

endmodule
