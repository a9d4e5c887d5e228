// ============================================================================
// pa_disp_timing_chk.sv : display timing marker checks
// ============================================================================

module pa_disp_timing_chk
  import pa_pkg::*;
(
    input logic                   clk_disp,
    input logic                   rst_disp_n,
    input logic                   running,
    input logic                   frame_start,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic                   active,
    input logic                   sof,
    input logic                   sol,
    input logic                   eol,
    input logic                   event_valid,
    input logic                   event_wready,
    input logic                   event_active
);

  a_markers_in_active :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) (sof || sol || eol) |-> active)
  else $error("pa_disp_timing: marker outside the active window");

  a_sof_is_sol :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) sof |-> sol)
  else $error("pa_disp_timing: start of frame without start of line");

  a_active_running :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n)
      (active || frame_start) |-> running)
  else $error("pa_disp_timing: active or frame start while stopped");

  a_frame_start_blank :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) frame_start |-> !active)
  else $error("pa_disp_timing: frame start in an active clock");

  a_frame_num_step :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) frame_start |-> frame_num == $past(
      frame_num
  ) + 1'b1)
  else $error("pa_disp_timing: frame number did not step");

  a_frame_num_stable :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) !frame_start |-> $stable(
      frame_num
  ))
  else $error("pa_disp_timing: frame number changed outside a frame start");

  a_event_taken :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n)
      event_valid && event_active |-> event_wready)
  else $error("pa_disp_timing: event dropped by a full crossing");

endmodule
