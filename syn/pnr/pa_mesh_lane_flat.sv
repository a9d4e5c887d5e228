// ============================================================================
// pa_mesh_lane_flat.sv : flat-port wrapper of the mesh interpolation lane
// ============================================================================

module pa_mesh_lane_flat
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
    // Offsets per pixel and channel axis
    // ========================================================================
    output logic signed [QUAD_PIX-1:0][5:0][19:0] mesh_q,
    output logic        [QUAD_PIX-1:0][5:0][11:0] mesh_r
);

  // ==========================================================================
  // Mesh lane
  // ==========================================================================
  pa_mesh_lane u_lane (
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
      .mesh_q    (mesh_q),
      .mesh_r    (mesh_r)
  );

endmodule
