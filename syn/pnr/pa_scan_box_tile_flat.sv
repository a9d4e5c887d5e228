// ============================================================================
// pa_scan_box_tile_flat.sv : flat-port wrapper of the probe tile box
// ============================================================================

module pa_scan_box_tile_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and source geometry
    // ========================================================================
    input logic                 clear,
    input logic [SRC_DIM_W-1:0] src_w,
    input logic [SRC_DIM_W-1:0] src_h,
    input logic                 border_mode,

    // ========================================================================
    // Probes
    // ========================================================================
    input  logic               in_valid,
    input  logic               in_probe,
    input  logic               in_skip,
    input  logic               in_prev_ok,
    input  logic               in_span2,
    input  logic [PROBE_W-1:0] in_k,
    input  logic [OUT_Y_W-1:0] in_y,
    output logic               span2_3,

    // ========================================================================
    // Segment ends and mesh bounds
    // ========================================================================
    input logic [1:0]                       low_w_5,
    input logic [1:0][           1:0][39:0] prod_14,
    input logic [1:0][MESH_OFS_W-1:0]       mesh_lo,
    input logic [1:0][MESH_OFS_W-1:0]       mesh_hi,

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
  // Tile box
  // ==========================================================================
  pa_scan_box_tile u_tile (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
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
      .span2_3       (span2_3),
      .low_w_5       (low_w_5),
      .prod_14       (prod_14),
      .mesh_lo       (mesh_lo),
      .mesh_hi       (mesh_hi),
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
