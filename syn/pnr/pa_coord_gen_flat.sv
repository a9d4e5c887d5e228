// ============================================================================
// pa_coord_gen_flat.sv : flat-port wrapper of the coordinate generator
// ============================================================================

module pa_coord_gen_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control, configuration and poses
    // ========================================================================
    input  logic                        frame_flush,
    input  logic                        frame_run,
    input  logic                        frame_abort,
    input  logic      [FRAME_NUM_W-1:0] frame_num,
    input  logic      [    SLICE_W-1:0] frame_slices_latched,
    output logic      [    SLICE_W-1:0] frame_coord_slice,
    output logic                        frame_coord_done,
    input  eye_cfg_t                    cfg,
    input  disp_cfg_t                   timing_cfg,
    input  pose_t     [            1:0] pose,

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
    // Coordinate quads
    // ========================================================================
    output logic        quad_valid,
    input  logic        quad_ready,
    output quad_coord_t quad_data
);

  pa_frame_if frame ();
  pa_mesh_if mesh ();
  pa_quad_if quad ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush          = frame_flush;
  assign frame.run            = frame_run;
  assign frame.abort          = frame_abort;
  assign frame.frame          = frame_num;
  assign frame.slices_latched = frame_slices_latched;
  assign frame_coord_slice    = frame.coord_slice;
  assign frame_coord_done     = frame.coord_done;

  assign mesh_rd_en           = mesh.coord_rd_en;
  assign mesh_rd_row          = mesh.coord_rd_row;
  assign mesh_rd_col          = mesh.coord_rd_col;
  assign mesh_release         = mesh.coord_release;
  assign mesh.coord_rd_top    = mesh_rd_top;
  assign mesh.coord_rd_bottom = mesh_rd_bottom;
  assign mesh.rows_ready      = mesh_rows_ready;

  assign quad_valid           = quad.valid;
  assign quad_data            = quad.data;
  assign quad.ready           = quad_ready;

  // ==========================================================================
  // Coordinate generator
  // ==========================================================================
  pa_coord_gen u_coord_gen (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .frame   (frame),
      .cfg     (cfg),
      .disp    (timing_cfg),
      .pose    (pose),
      .mesh    (mesh),
      .quad_out(quad)
  );

endmodule
