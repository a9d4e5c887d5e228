// ============================================================================
// pa_frame_ctrl_chk.sv : frame sequencing checks
// ============================================================================

module pa_frame_ctrl_chk
  import pa_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               run,
    input logic               abort,
    input logic               rd_busy,
    input logic               start,
    input logic               stop,
    input logic               in_frame,
    input logic [SLICE_W-1:0] slices_latched
);

  a_flush_idle_reads :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !rd_busy)
  else $error("pa_frame_ctrl: flush with a read in flight");

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush)
  else $error("pa_frame_ctrl: flush longer than one clock");

  a_run_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> run && !abort)
  else $error("pa_frame_ctrl: run did not rise after flush");

  a_run_needs_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(run) |-> $past(flush))
  else $error("pa_frame_ctrl: run rose without a flush");

  a_not_run_and_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(run && abort))
  else $error("pa_frame_ctrl: run and abort together");

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) abort && !flush |=> abort)
  else $error("pa_frame_ctrl: abort dropped before a flush");

  a_stop_aborts :
  assert property (@(posedge clk) disable iff (!rst_n) stop && !start |=> abort && !in_frame)
  else $error("pa_frame_ctrl: abort event left the frame running");

  a_slices_grow :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> slices_latched >= $past(
      slices_latched
  ))
  else $error("pa_frame_ctrl: latched slice count went down within a frame");

endmodule
