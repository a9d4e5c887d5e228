// ============================================================================
// pa_frame_ctrl.sv : per-eye frame sequencer
// ============================================================================

module pa_frame_ctrl
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register file
    input logic                   enable,
    input logic                   disp_in_reset,
    input logic                   frame_start,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic                   slice_latch,
    input logic [    SLICE_W-1:0] latch_slice,
    input logic [    OUT_Y_W-1:0] vact,

    // Output FIFO
    input logic underflow,
    input logic line_done,

    // Eye units
    pa_frame_if.ctrl frame,

    // Status
    output logic             in_frame,
    output logic [IRQ_W-1:0] evt,
    output logic             cnt_frame,
    output logic             cnt_abort,
    output logic             cnt_pose_overrun
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_WAIT = 2'd1,
    ST_RUN  = 2'd2
  } state_e;

  state_e                   state;
  logic                     abort_q;
  logic                     run_q;
  logic   [FRAME_NUM_W-1:0] frame_q;
  logic   [    SLICE_W-1:0] slices_q;
  logic   [    OUT_Y_W-1:0] lines_q;

  // ==========================================================================
  // Events
  // ==========================================================================
  logic                     busy;
  logic                     start;
  logic                     reset_abort;
  logic                     overrun;
  logic                     stop;
  logic                     last_line;
  logic   [      SLICE_W:0] coord_reach;

  assign busy = state != ST_IDLE;
  assign start = frame_start && enable && !disp_in_reset;

  // A slice latch overruns when it would overwrite the pose of a slice that
  // the coordinate generator has not finished. Before the flush the
  // generator still reports the last frame, so its slice counts as zero.
  assign coord_reach = (state == ST_RUN) ? {1'b0, frame.coord_slice} + (SLICE_W + 1)'(2)
                                         : (SLICE_W + 1)'(2);
  assign overrun     = busy && slice_latch && !(state == ST_RUN && frame.coord_done) &&
                       ({1'b0, latch_slice} >= coord_reach);

  assign reset_abort = busy && disp_in_reset;
  assign stop = busy && (!enable || disp_in_reset || underflow || overrun);
  assign last_line = (state == ST_RUN) && line_done && (lines_q + 1'b1 == vact);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  assign frame.flush = (state == ST_WAIT) && !start && !stop && !frame.rd_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= ST_IDLE;
      abort_q <= 1'b0;
      run_q   <= 1'b0;
      frame_q <= '0;
      lines_q <= '0;
    end else if (start) begin
      state   <= ST_WAIT;
      abort_q <= abort_q || busy;
      run_q   <= 1'b0;
      frame_q <= frame_num;
      lines_q <= '0;
    end else if (stop) begin
      state   <= ST_IDLE;
      abort_q <= 1'b1;
      run_q   <= 1'b0;
    end else if (frame.flush) begin
      state   <= ST_RUN;
      abort_q <= 1'b0;
      run_q   <= 1'b1;
    end else if (last_line) begin
      state   <= ST_IDLE;
      run_q   <= 1'b0;
      lines_q <= lines_q + 1'b1;
    end else if (state == ST_RUN && line_done) begin
      lines_q <= lines_q + 1'b1;
    end
  end

  // Slices latched in this frame; the latch of slice s opens slice s.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slices_q <= '0;
    end else if (start) begin
      slices_q <= '0;
    end else if (slice_latch && busy) begin
      slices_q <= latch_slice + 1'b1;
    end
  end

  assign frame.abort          = abort_q;
  assign frame.run            = run_q;
  assign frame.frame          = frame_q;
  assign frame.slices_latched = slices_q;

  // ==========================================================================
  // Status and counters
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt              <= '0;
      cnt_frame        <= 1'b0;
      cnt_abort        <= 1'b0;
      cnt_pose_overrun <= 1'b0;
    end else begin
      evt                   <= '0;
      evt[IRQ_UNDERFLOW]    <= underflow || (reset_abort && !start);
      evt[IRQ_POSE_OVERRUN] <= overrun && !start;
      cnt_frame             <= start;
      cnt_abort             <= (start && busy) || (stop && !start);
      cnt_pose_overrun      <= overrun && !start;
    end
  end

  assign in_frame = busy;

endmodule
