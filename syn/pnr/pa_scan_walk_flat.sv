// ============================================================================
// pa_scan_walk_flat.sv : flat-port wrapper of the scan-ahead probe walk
// ============================================================================

module pa_scan_walk_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control, configuration and poses
    // ========================================================================
    input logic                    flush,
    input logic                    abort,
    input logic                    live,
    input logic      [SLICE_W-1:0] slices_latched,
    input eye_cfg_t                cfg,
    input disp_cfg_t               disp,
    input logic                    slice_latch,
    input logic      [SLICE_W-1:0] latch_slice,
    input pose_t     [        1:0] pose,
    input pose_t                   pose_committed,
    input logic                    pose_commit,

    // ========================================================================
    // Demand quads and retire count, observed
    // ========================================================================
    input  logic                  quad_fire,
    input  logic [   OUT_Y_W-1:0] quad_line,
    input  logic [  OUT_QX_W-1:0] quad_qx,
    input  logic [QUAD_SEQ_W-1:0] retire_count,
    output logic [   OUT_Y_W-1:0] reach_line,
    output logic [   OUT_X_W-1:0] reach_x,
    output logic [QUAD_SEQ_W-1:0] retired,

    // ========================================================================
    // Mesh buffer reads
    // ========================================================================
    input  logic [MESH_IDX_W-1:0] rows_ready,
    input  logic [MESH_IDX_W-1:0] mesh_release,
    output logic                  mesh_rd_en,
    output logic [MESH_IDX_W-1:0] mesh_rd_row,
    output logic [MESH_IDX_W-1:0] mesh_rd_col,

    // ========================================================================
    // Probes
    // ========================================================================
    input  logic                        credit_ok,
    output logic        [PF_LEAD_W-1:0] lead,
    output logic                        mesh_on,
    output logic        [SRC_DIM_W-1:0] src_w,
    output logic        [SRC_DIM_W-1:0] src_h,
    output logic                        border_mode,
    output logic                        jump,
    output logic                        issue,
    output logic                        issue_probe,
    output logic                        prime,
    output logic                        slot_read,
    output logic                        run_pending,
    output logic                        span2,
    output logic                        released,
    output logic                        prev_ok,
    output logic        [  OUT_Y_W-1:0] walk_y,
    output logic        [  PROBE_W-1:0] walk_k,
    output logic        [  OUT_X_W-1:0] probe_x,
    output homography_t                 walk_hom
);

  // ==========================================================================
  // Probe walk
  // ==========================================================================
  pa_scan_walk u_walk (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .flush         (flush),
      .abort         (abort),
      .live          (live),
      .slices_latched(slices_latched),
      .cfg           (cfg),
      .disp          (disp),
      .slice_latch   (slice_latch),
      .latch_slice   (latch_slice),
      .pose          (pose),
      .pose_committed(pose_committed),
      .pose_commit   (pose_commit),
      .quad_fire     (quad_fire),
      .quad_line     (quad_line),
      .quad_qx       (quad_qx),
      .retire_count  (retire_count),
      .reach_line    (reach_line),
      .reach_x       (reach_x),
      .retired       (retired),
      .rows_ready    (rows_ready),
      .mesh_release  (mesh_release),
      .mesh_rd_en    (mesh_rd_en),
      .mesh_rd_row   (mesh_rd_row),
      .mesh_rd_col   (mesh_rd_col),
      .credit_ok     (credit_ok),
      .lead          (lead),
      .mesh_on       (mesh_on),
      .src_w         (src_w),
      .src_h         (src_h),
      .border_mode   (border_mode),
      .jump          (jump),
      .issue         (issue),
      .issue_probe   (issue_probe),
      .prime         (prime),
      .slot_read     (slot_read),
      .run_pending   (run_pending),
      .span2         (span2),
      .released      (released),
      .prev_ok       (prev_ok),
      .walk_y        (walk_y),
      .walk_k        (walk_k),
      .probe_x       (probe_x),
      .walk_hom      (walk_hom)
  );

endmodule
