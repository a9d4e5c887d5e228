// ============================================================================
// pa_frame_ctrl_flat.sv : flat-port wrapper of the frame sequencer for layout
// ============================================================================

module pa_frame_ctrl_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Register file and output FIFO
    // ========================================================================
    input logic                   enable,
    input logic                   eye_disp_in_reset,
    input logic                   frame_start,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic                   slice_latch,
    input logic [    SLICE_W-1:0] latch_slice,
    input logic [    OUT_Y_W-1:0] vact,
    input logic                   underflow,
    input logic                   line_done,

    // ========================================================================
    // Eye units
    // ========================================================================
    output logic                   frame_flush,
    output logic                   frame_run,
    output logic                   frame_abort,
    output logic [FRAME_NUM_W-1:0] frame_current,
    output logic [    SLICE_W-1:0] frame_slices_latched,
    input  logic                   frame_rd_busy,
    input  logic [    SLICE_W-1:0] frame_coord_slice,
    input  logic                   frame_coord_done,

    // ========================================================================
    // Status
    // ========================================================================
    output logic             in_frame,
    output logic [IRQ_W-1:0] evt,
    output logic             cnt_frame,
    output logic             cnt_abort,
    output logic             cnt_pose_overrun
);

  pa_frame_if frame ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame_flush          = frame.flush;
  assign frame_run            = frame.run;
  assign frame_abort          = frame.abort;
  assign frame_current        = frame.frame;
  assign frame_slices_latched = frame.slices_latched;
  assign frame.rd_busy        = frame_rd_busy;
  assign frame.coord_slice    = frame_coord_slice;
  assign frame.coord_done     = frame_coord_done;

  // ==========================================================================
  // Frame sequencer
  // ==========================================================================
  pa_frame_ctrl u_frame_ctrl (
      .clk             (clk_core),
      .rst_n           (rst_core_n),
      .enable          (enable),
      .disp_in_reset   (eye_disp_in_reset),
      .frame_start     (frame_start),
      .frame_num       (frame_num),
      .slice_latch     (slice_latch),
      .latch_slice     (latch_slice),
      .vact            (vact),
      .underflow       (underflow),
      .line_done       (line_done),
      .frame           (frame),
      .in_frame        (in_frame),
      .evt             (evt),
      .cnt_frame       (cnt_frame),
      .cnt_abort       (cnt_abort),
      .cnt_pose_overrun(cnt_pose_overrun)
  );

endmodule
