// ============================================================================
// pa_mesh_walk_flat.sv : flat-port wrapper of the mesh row walk for layout
// ============================================================================

module pa_mesh_walk_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and mesh geometry
    // ========================================================================
    input logic               clear,
    input logic               start,
    input logic [ CELL_W-1:0] cell_w,
    input logic [ CELL_W-1:0] cell_h,
    input logic [OUT_Y_W-1:0] lines,
    input logic [       12:0] n,
    input logic [       30:0] n_recip,

    // ========================================================================
    // Mesh buffer reads
    // ========================================================================
    output logic                        mesh_rd_en,
    output logic       [MESH_IDX_W-1:0] mesh_rd_row,
    output logic       [MESH_IDX_W-1:0] mesh_rd_col,
    input  mesh_vert_t                  mesh_rd_top,
    input  mesh_vert_t                  mesh_rd_bottom,
    output logic       [MESH_IDX_W-1:0] mesh_release,
    input  logic       [MESH_IDX_W-1:0] mesh_rows_ready,

    // ========================================================================
    // Row steps and starts
    // ========================================================================
    output logic              step_valid,
    output logic [ 5:0][29:0] step_data,
    input  logic              step_pop,
    output logic              start_valid,
    output logic [ 5:0][29:0] start_data,
    input  logic              start_pop,
    output logic [18:0]       produced
);

  pa_mesh_if mesh ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign mesh_rd_en           = mesh.coord_rd_en;
  assign mesh_rd_row          = mesh.coord_rd_row;
  assign mesh_rd_col          = mesh.coord_rd_col;
  assign mesh_release         = mesh.coord_release;
  assign mesh.coord_rd_top    = mesh_rd_top;
  assign mesh.coord_rd_bottom = mesh_rd_bottom;
  assign mesh.rows_ready      = mesh_rows_ready;

  // ==========================================================================
  // Mesh walk
  // ==========================================================================
  pa_mesh_walk u_walk (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .clear      (clear),
      .start      (start),
      .cell_w     (cell_w),
      .cell_h     (cell_h),
      .lines      (lines),
      .n          (n),
      .n_recip    (n_recip),
      .mesh       (mesh),
      .step_valid (step_valid),
      .step_data  (step_data),
      .step_pop   (step_pop),
      .start_valid(start_valid),
      .start_data (start_data),
      .start_pop  (start_pop),
      .produced   (produced)
  );

endmodule
