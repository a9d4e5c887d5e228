// ============================================================================
// pa_regs_eye_chk.sv : shadow, pose and interrupt checks for one eye
// ============================================================================

module pa_regs_eye_chk
  import pa_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  frame_start,
    input logic                  slice_latch,
    input logic                  eye_frame_start,
    input logic                  eye_slice_latch,
    input logic                  commit,
    input logic                  commit_set,
    input logic                  swap,
    input logic                  pose_commit,
    input logic [     IRQ_W-1:0] irq_status,
    input logic [     IRQ_W-1:0] irq_enable,
    input logic [     IRQ_W-1:0] irq_events,
    input logic                  irq,
    input logic [           1:0] latched_valid,
    input logic                  dbg_req,
    input logic                  dbg_req_ready,
    input logic                  dbg_busy,
    input logic [DBG_ADDR_W-1:0] dbg_req_addr,
    input logic                  dbg_rsp_valid
);

  // ==========================================================================
  // Shadow swap
  // ==========================================================================
  a_swap_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> frame_start && commit)
  else $error("pa_regs_eye: swap without a registered commit");

  a_commit_cleared_by_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !frame_start && !commit_set |=> commit)
  else $error("pa_regs_eye: COMMIT cleared outside a frame start");

  a_commit_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) commit_set |=> commit)
  else $error("pa_regs_eye: COMMIT set lost");

  a_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_start && slice_latch))
  else $error("pa_regs_eye: frame start and slice latch in one clock");

  // ==========================================================================
  // Events to the eye
  // ==========================================================================
  // Each event reaches the eye exactly once, one clock after the register
  // file took it, and never from a clock spent in reset.
  a_eye_latch_from_event :
  assert property (@(posedge clk) disable iff (!rst_n) eye_slice_latch == $past(
      slice_latch && rst_n
  ))
  else $error("pa_regs_eye: slice latch to the eye without a latch event");

  a_eye_start_from_event :
  assert property (@(posedge clk) disable iff (!rst_n) eye_frame_start == $past(
      frame_start && rst_n
  ))
  else $error("pa_regs_eye: frame start to the eye without a frame start event");

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq_events != '0 |=> (irq_status & $past(
      irq_events
  )) == $past(
      irq_events
  ))
  else $error("pa_regs_eye: event did not set its status bit");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("pa_regs_eye: irq does not follow status and enable");

  // ==========================================================================
  // Debug request
  // ==========================================================================
  a_dbg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbg_req && !dbg_req_ready |=> dbg_req && $stable(
      dbg_req_addr
  ))
  else $error("pa_regs_eye: debug request withdrawn");

  a_dbg_rsp_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_rsp_valid |-> dbg_busy)
  else $error("pa_regs_eye: debug response without a request");

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_commit_in_swap :
  cover property (@(posedge clk) disable iff (!rst_n) commit_set && frame_start);

  c_pose_commit_in_latch :
  cover property (@(posedge clk) disable iff (!rst_n) pose_commit && slice_latch);

  logic unused_latched;
  assign unused_latched = ^latched_valid;

endmodule
