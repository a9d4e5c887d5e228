// ============================================================================
// pa_mesh_lane_pixel_flat.sv : flat-port wrapper of one mesh pixel lane
// ============================================================================

module pa_mesh_lane_pixel_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and mesh geometry
    // ========================================================================
    input logic        clear,
    input logic        mesh_en,
    input logic [12:0] n,

    // ========================================================================
    // Weights, walk operands and stage control
    // ========================================================================
    input logic [2:0]       alpha_1,
    input logic [2:0]       beta_1,
    input logic [5:0][29:0] base_1,
    input logic [5:0][29:0] current_1,
    input logic [5:0][29:0] head_1,
    input logic [4:1][14:0] n_multiple,
    input logic             valid_3,
    input logic             load_3,
    input logic             prologue_3,

    // ========================================================================
    // Offsets per channel axis
    // ========================================================================
    output logic signed [5:0][19:0] mesh_q,
    output logic        [5:0][11:0] mesh_r
);

  // ==========================================================================
  // Pixel lane
  // ==========================================================================
  pa_mesh_lane_pixel u_pixel (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .clear     (clear),
      .mesh_en   (mesh_en),
      .n         (n),
      .alpha_1   (alpha_1),
      .beta_1    (beta_1),
      .base_1    (base_1),
      .current_1 (current_1),
      .head_1    (head_1),
      .n_multiple(n_multiple),
      .valid_3   (valid_3),
      .load_3    (load_3),
      .prologue_3(prologue_3),
      .mesh_q    (mesh_q),
      .mesh_r    (mesh_r)
  );

endmodule
