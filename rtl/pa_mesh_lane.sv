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

  // Lane k holds M / N of pixel x0 + k as quotient and remainder. The walk
  // values appear on mesh_q and mesh_r 4 clocks after valid.
  localparam int unsigned NumAxes = 2 * NUM_CH;

  // ==========================================================================
  // Row steps, starts and weights
  // ==========================================================================
  logic [QUAD_PIX-1:0][ 2:0] alpha_1;
  logic [QUAD_PIX-1:0][ 2:0] beta_1;
  logic [ NumAxes-1:0][29:0] base_1;
  logic [ NumAxes-1:0][29:0] current_1;
  logic [ NumAxes-1:0][29:0] head_1;
  logic [         4:1][14:0] n_multiple;
  logic                      valid_3;
  logic                      load_3;
  logic                      prologue_3;

  pa_mesh_lane_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .mesh_en   (mesh_en),
      .cell_w    (cell_w),
      .n         (n),
      .valid     (valid),
      .prologue  (prologue),
      .last      (last),
      .step_data (step_data),
      .step_pop  (step_pop),
      .start_data(start_data),
      .start_pop (start_pop),
      .alpha_1   (alpha_1),
      .beta_1    (beta_1),
      .base_1    (base_1),
      .current_1 (current_1),
      .head_1    (head_1),
      .n_multiple(n_multiple),
      .valid_3   (valid_3),
      .load_3    (load_3),
      .prologue_3(prologue_3)
  );

  // ==========================================================================
  // Pixel lanes
  // ==========================================================================
  for (genvar k = 0; k < QUAD_PIX; k++) begin : g_pixel
    pa_mesh_lane_pixel u_pixel (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .mesh_en   (mesh_en),
        .n         (n),
        .alpha_1   (alpha_1[k]),
        .beta_1    (beta_1[k]),
        .base_1    (base_1),
        .current_1 (current_1),
        .head_1    (head_1),
        .n_multiple(n_multiple),
        .valid_3   (valid_3),
        .load_3    (load_3),
        .prologue_3(prologue_3),
        .mesh_q    (mesh_q[k]),
        .mesh_r    (mesh_r[k])
    );
  end

endmodule
