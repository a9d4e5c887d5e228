// ============================================================================
// pa_mesh_lane_step_flat.sv : flat-port wrapper of the mesh lane step control
// ============================================================================

module pa_mesh_lane_step_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and mesh geometry
    // ========================================================================
    input logic              clear,
    input logic              mesh_en,
    input logic [CELL_W-1:0] cell_w,
    input logic [      12:0] n,
    input logic              valid,
    input logic              prologue,
    input logic              last,

    // ========================================================================
    // Row steps and starts
    // ========================================================================
    input  logic [5:0][29:0] step_data,
    output logic             step_pop,
    input  logic [5:0][29:0] start_data,
    output logic             start_pop,

    // ========================================================================
    // Weights, walk operands and stage control of the pixel lanes
    // ========================================================================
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

  // ==========================================================================
  // Step control
  // ==========================================================================
  pa_mesh_lane_step u_step (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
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

endmodule
