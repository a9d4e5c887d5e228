// ============================================================================
// pa_cover_regs_eye.sv : cover points of the per-eye registers
// ============================================================================

module pa_cover_regs_eye (
    input logic clk,
    input logic rst_n,
    input logic commit_set,
    input logic frame_start,
    input logic pose_commit,
    input logic slice_latch
);

  // ==========================================================================
  // Shadow swap
  // ==========================================================================
  c_commit_on_swap :
  cover property (@(posedge clk) disable iff (!rst_n) commit_set && frame_start);

  // ==========================================================================
  // Pose mailbox
  // ==========================================================================
  c_pose_commit_on_latch :
  cover property (@(posedge clk) disable iff (!rst_n) pose_commit && slice_latch);

endmodule
