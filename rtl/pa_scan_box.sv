// ============================================================================
// pa_scan_box.sv : coarse source box of one prefetch probe
// ============================================================================

module pa_scan_box
  import pa_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        mesh_on,
    input  logic        [SRC_DIM_W-1:0] src_w,
    input  logic        [SRC_DIM_W-1:0] src_h,
    input  logic                        border_mode,
    input  logic                        in_valid,
    input  logic                        in_probe,
    input  logic                        in_read,
    input  logic                        in_run_start,
    input  logic                        in_span2,
    input  logic                        in_skip,
    input  logic                        in_prev_ok,
    input  logic        [  PROBE_W-1:0] in_k,
    input  logic        [  OUT_X_W-1:0] in_x,
    input  logic        [  OUT_Y_W-1:0] in_y,
    input  homography_t                 in_hom,
    input  mesh_vert_t                  mesh_top,
    input  mesh_vert_t                  mesh_bottom,
    output logic                        out_valid,
    output logic                        out_empty,
    output logic        [ TILE_X_W-1:0] out_tx0,
    output logic        [ TILE_X_W-1:0] out_tx1,
    output logic        [ TILE_Y_W-1:0] out_ty0,
    output logic        [ TILE_Y_W-1:0] out_ty1,
    output logic                        out_prev_valid,
    output logic        [ TILE_X_W-1:0] out_ptx0,
    output logic        [ TILE_X_W-1:0] out_ptx1,
    output logic        [ TILE_Y_W-1:0] out_pty0,
    output logic        [ TILE_Y_W-1:0] out_pty1,
    output logic        [  OUT_Y_W-1:0] out_y,
    output logic        [  PROBE_W-1:0] out_k
);

  localparam int unsigned NumEnds = 2;
  localparam int unsigned ProdW = 40;

  logic [NumEnds-1:0][           1:0][     47:0] num_5;
  logic [NumEnds-1:0][          49:0]            den_5;
  logic [NumEnds-1:0]                            low_w_5;
  logic [NumEnds-1:0][           1:0][ProdW-1:0] prod_14;
  logic [        1:0][MESH_OFS_W-1:0]            mesh_lo;
  logic [        1:0][MESH_OFS_W-1:0]            mesh_hi;
  logic                                          span2_3;

  // ==========================================================================
  // Homography at both ends
  // ==========================================================================
  pa_scan_box_hom u_hom (
      .clk      (clk),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_hom   (in_hom),
      .out_num  (num_5),
      .out_den  (den_5),
      .out_low_w(low_w_5)
  );

  // ==========================================================================
  // Segment ends
  // ==========================================================================
  for (genvar e = 0; e < NumEnds; e++) begin : g_end
    pa_scan_box_end u_end (
        .clk     (clk),
        .in_num  (num_5[e]),
        .in_den  (den_5[e][47:0]),
        .out_prod(prod_14[e])
    );
  end

  // ==========================================================================
  // Mesh bounds
  // ==========================================================================
  pa_scan_box_mesh u_mesh (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .mesh_on     (mesh_on),
      .in_valid    (in_valid),
      .in_read     (in_read),
      .in_run_start(in_run_start),
      .mesh_top    (mesh_top),
      .mesh_bottom (mesh_bottom),
      .span2_3     (span2_3),
      .out_lo      (mesh_lo),
      .out_hi      (mesh_hi)
  );

  // ==========================================================================
  // Tile box
  // ==========================================================================
  pa_scan_box_tile u_tile (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .src_w         (src_w),
      .src_h         (src_h),
      .border_mode   (border_mode),
      .in_valid      (in_valid),
      .in_probe      (in_probe),
      .in_skip       (in_skip),
      .in_prev_ok    (in_prev_ok),
      .in_span2      (in_span2),
      .in_k          (in_k),
      .in_y          (in_y),
      .low_w_5       (low_w_5),
      .prod_14       (prod_14),
      .mesh_lo       (mesh_lo),
      .mesh_hi       (mesh_hi),
      .span2_3       (span2_3),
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
