// ============================================================================
// pa_mesh_blend_flat.sv : one vertical blend lane of the mesh walk
// ============================================================================

module pa_mesh_blend_flat
  import pa_pkg::*;
(
    input logic clk_core,

    input  logic        [    CELL_W-1:0] cell_w,
    input  logic        [    CELL_W-1:0] weight_top,
    input  logic        [    CELL_W-1:0] weight_bottom,
    input  logic        [MESH_OFS_W-1:0] top,
    input  logic        [MESH_OFS_W-1:0] bottom,
    input  logic                         valid,
    input  logic                         start,
    input  logic                         step,
    output logic signed [          28:0] value
);

  // ==========================================================================
  // Blend lane
  // ==========================================================================
  pa_mesh_blend u_blend (
      .clk          (clk_core),
      .cell_w       (cell_w),
      .weight_top   (weight_top),
      .weight_bottom(weight_bottom),
      .top          (top),
      .bottom       (bottom),
      .valid        (valid),
      .start        (start),
      .step         (step),
      .value        (value)
  );

endmodule
