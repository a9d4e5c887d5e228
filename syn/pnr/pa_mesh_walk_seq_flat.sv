// ============================================================================
// pa_mesh_walk_seq_flat.sv : row and cell stepping of the mesh walk
// ============================================================================

module pa_mesh_walk_seq_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and mesh geometry
    // ========================================================================
    input logic               clear,
    input logic               start,
    input logic [ CELL_W-1:0] cell_h,
    input logic [OUT_Y_W-1:0] lines,
    input logic               step_room,
    input logic               start_room,

    // ========================================================================
    // Mesh buffer reads
    // ========================================================================
    input  logic [MESH_IDX_W-1:0] mesh_rows_ready,
    output logic                  mesh_rd_en,
    output logic [MESH_IDX_W-1:0] mesh_rd_row,
    output logic [MESH_IDX_W-1:0] mesh_rd_col,
    output logic [MESH_IDX_W-1:0] mesh_release,

    // ========================================================================
    // Slot control
    // ========================================================================
    output logic              issue_step,
    output logic              issue_start,
    output logic              blend_valid,
    output logic              blend_start,
    output logic              blend_step,
    output logic [CELL_W-1:0] weight_top,
    output logic [CELL_W-1:0] weight_bottom,
    output logic              push_step,
    output logic              push_start
);

  // ==========================================================================
  // Row and cell stepping
  // ==========================================================================
  pa_mesh_walk_seq u_seq (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .clear        (clear),
      .start        (start),
      .cell_h       (cell_h),
      .lines        (lines),
      .step_room    (step_room),
      .start_room   (start_room),
      .rows_ready   (mesh_rows_ready),
      .rd_en        (mesh_rd_en),
      .rd_row       (mesh_rd_row),
      .rd_col       (mesh_rd_col),
      .release_row  (mesh_release),
      .issue_step   (issue_step),
      .issue_start  (issue_start),
      .blend_valid  (blend_valid),
      .blend_start  (blend_start),
      .blend_step   (blend_step),
      .weight_top   (weight_top),
      .weight_bottom(weight_bottom),
      .push_step    (push_step),
      .push_start   (push_start)
  );

endmodule
