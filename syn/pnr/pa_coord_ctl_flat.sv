// ============================================================================
// pa_coord_ctl_flat.sv : issue and control pipeline of the coordinates
// ============================================================================

module pa_coord_ctl_flat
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
    input  eye_cfg_t                    cfg,
    input  disp_cfg_t                   timing_cfg,
    input  pose_t     [            1:0] pose,

    // ========================================================================
    // Unit feedback
    // ========================================================================
    input logic [18:0] produced,
    input logic [ 5:0] out_count,
    input logic [30:0] lane0_quotient,

    // ========================================================================
    // Frame constants, operands and stage taps
    // ========================================================================
    output logic        [           12:0] n_area,
    output logic        [           30:0] n_recip,
    output logic                          mesh_on,
    output logic                          walk_start,
    output homography_t                   hom,
    output logic        [    OUT_X_W-1:0] x0,
    output logic        [    OUT_Y_W-1:0] y,
    output logic                          recip_w,
    output logic                          recip_nx,
    output logic                          lane_valid,
    output logic                          lane_prologue,
    output logic                          lane_last,
    output logic        [FRAME_NUM_W-1:0] sum_frame,
    output logic        [    OUT_Y_W-1:0] sum_line,
    output logic        [   OUT_QX_W-1:0] sum_qx,
    output logic                          sum_sof,
    output logic                          sum_eol,
    output logic                          push,
    output logic        [            6:0] inflight
);

  // ==========================================================================
  // Coordinate control
  // ==========================================================================
  pa_coord_ctl u_ctl (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .flush         (frame_flush),
      .run           (frame_run),
      .abort         (frame_abort),
      .frame_num     (frame_num),
      .slices_latched(frame_slices_latched),
      .coord_slice   (frame_coord_slice),
      .cfg           (cfg),
      .disp          (timing_cfg),
      .pose          (pose),
      .produced      (produced),
      .out_count     (out_count),
      .lane0_quotient(lane0_quotient),
      .n_area        (n_area),
      .n_recip       (n_recip),
      .mesh_on       (mesh_on),
      .walk_start    (walk_start),
      .hom           (hom),
      .x0            (x0),
      .y             (y),
      .recip_w       (recip_w),
      .recip_nx      (recip_nx),
      .lane_valid    (lane_valid),
      .lane_prologue (lane_prologue),
      .lane_last     (lane_last),
      .sum_frame     (sum_frame),
      .sum_line      (sum_line),
      .sum_qx        (sum_qx),
      .sum_sof       (sum_sof),
      .sum_eol       (sum_eol),
      .push          (push),
      .inflight      (inflight)
  );

endmodule
