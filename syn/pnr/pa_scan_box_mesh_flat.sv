// ============================================================================
// pa_scan_box_mesh_flat.sv : flat-port wrapper of the probe mesh bounds
// ============================================================================

module pa_scan_box_mesh_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control
    // ========================================================================
    input logic clear,
    input logic mesh_on,
    input logic in_valid,
    input logic in_read,
    input logic in_run_start,
    input logic span2_3,

    // ========================================================================
    // Mesh vertices
    // ========================================================================
    input mesh_vert_t mesh_top,
    input mesh_vert_t mesh_bottom,

    // ========================================================================
    // Offset bounds
    // ========================================================================
    output logic [1:0][MESH_OFS_W-1:0] out_lo,
    output logic [1:0][MESH_OFS_W-1:0] out_hi
);

  // ==========================================================================
  // Mesh bounds
  // ==========================================================================
  pa_scan_box_mesh u_mesh (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .clear       (clear),
      .mesh_on     (mesh_on),
      .in_valid    (in_valid),
      .in_read     (in_read),
      .in_run_start(in_run_start),
      .span2_3     (span2_3),
      .mesh_top    (mesh_top),
      .mesh_bottom (mesh_bottom),
      .out_lo      (out_lo),
      .out_hi      (out_hi)
  );

endmodule
