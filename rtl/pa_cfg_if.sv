// ============================================================================
// pa_cfg_if.sv : register file to one eye
// ============================================================================

// cfg changes only in the frame-start swap. pose[p] holds the pose latched
// for the last slice of parity p, and pose_slice[p] names that slice.
// pose_commit pulses in the clock after a POSE_COMMIT write, when
// pose_committed already holds the new pose.
interface pa_cfg_if;
  import pa_pkg::*;

  // Configuration
  eye_cfg_t                          cfg;
  disp_cfg_t                         disp;
  logic                              enable;
  logic                              disp_in_reset;

  // Frame and slice events
  logic                              frame_start;
  logic [FRAME_NUM_W-1:0]            frame_num;
  logic                              slice_latch;
  logic [SLICE_W-1:0]                latch_slice;

  // Latched pose table
  pose_t [1:0]                       pose;
  logic  [1:0][SLICE_W-1:0]          pose_slice;
  logic  [1:0]                       pose_valid;

  // Pose mailbox, for the prefetcher's prediction
  pose_t                             pose_committed;
  logic                              pose_commit;

  // Status events into the interrupt register
  logic [IRQ_W-1:0]                  evt;

  modport regs(
      output cfg,
      output disp,
      output enable,
      output disp_in_reset,
      output frame_start,
      output frame_num,
      output slice_latch,
      output latch_slice,
      output pose,
      output pose_slice,
      output pose_valid,
      output pose_committed,
      output pose_commit,
      input  evt
  );

  modport eye(
      input  cfg,
      input  disp,
      input  enable,
      input  disp_in_reset,
      input  frame_start,
      input  frame_num,
      input  slice_latch,
      input  latch_slice,
      input  pose,
      input  pose_slice,
      input  pose_valid,
      input  pose_committed,
      input  pose_commit,
      output evt
  );
endinterface
