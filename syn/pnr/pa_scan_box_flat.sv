// ============================================================================
// pa_scan_box_flat.sv : flat-port wrapper of the prefetch probe box stage
// ============================================================================

module pa_scan_box_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and source geometry
    // ========================================================================
    input logic                 clear,
    input logic                 mesh_on,
    input logic [SRC_DIM_W-1:0] src_w,
    input logic [SRC_DIM_W-1:0] src_h,
    input logic                 border_mode,

    // ========================================================================
    // Probes
    // ========================================================================
    input logic                      in_valid,
    input logic                      in_probe,
    input logic                      in_read,
    input logic                      in_run_start,
    input logic                      in_span2,
    input logic                      in_skip,
    input logic                      in_prev_ok,
    input logic        [PROBE_W-1:0] in_k,
    input logic        [OUT_X_W-1:0] in_x,
    input logic        [OUT_Y_W-1:0] in_y,
    input homography_t               in_hom,
    input mesh_vert_t                mesh_top,
    input mesh_vert_t                mesh_bottom,

    // ========================================================================
    // Tile boxes
    // ========================================================================
    output logic                out_valid,
    output logic                out_empty,
    output logic [TILE_X_W-1:0] out_tx0,
    output logic [TILE_X_W-1:0] out_tx1,
    output logic [TILE_Y_W-1:0] out_ty0,
    output logic [TILE_Y_W-1:0] out_ty1,
    output logic                out_prev_valid,
    output logic [TILE_X_W-1:0] out_ptx0,
    output logic [TILE_X_W-1:0] out_ptx1,
    output logic [TILE_Y_W-1:0] out_pty0,
    output logic [TILE_Y_W-1:0] out_pty1,
    output logic [ OUT_Y_W-1:0] out_y,
    output logic [ PROBE_W-1:0] out_k
);

  // ==========================================================================
  // Probe box stage
  // ==========================================================================
  pa_scan_box u_box (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .clear         (clear),
      .mesh_on       (mesh_on),
      .src_w         (src_w),
      .src_h         (src_h),
      .border_mode   (border_mode),
      .in_valid      (in_valid),
      .in_probe      (in_probe),
      .in_read       (in_read),
      .in_run_start  (in_run_start),
      .in_span2      (in_span2),
      .in_skip       (in_skip),
      .in_prev_ok    (in_prev_ok),
      .in_k          (in_k),
      .in_x          (in_x),
      .in_y          (in_y),
      .in_hom        (in_hom),
      .mesh_top      (mesh_top),
      .mesh_bottom   (mesh_bottom),
      .out_valid     (out_valid),
      .out_empty     (out_empty),
      .out_tx0       (out_tx0),
      .out_tx1       (out_tx1),
      .out_ty0       (out_ty0),
      .out_ty1       (out_ty1),
      .out_prev_valid(out_prev_valid),
      .out_ptx0      (out_ptx0),
      .out_ptx1      (out_ptx1),
      .out_pty0      (out_pty0),
      .out_pty1      (out_pty1),
      .out_y         (out_y),
      .out_k         (out_k)
  );

endmodule
