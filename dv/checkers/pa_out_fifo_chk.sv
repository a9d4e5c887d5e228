// ============================================================================
// pa_out_fifo_chk.sv : output FIFO handshake and stream checks
// ============================================================================

module pa_out_fifo_chk
  import pa_pkg::*;
(
    input logic      clk_core,
    input logic      rst_core_n,
    input logic      in_valid,
    input logic      in_ready,
    input out_quad_t in_data,
    input logic      abort,
    input logic      wvalid,
    input logic      wready,
    input logic      line_done,
    input logic      clk_disp,
    input logic      rst_disp_n,
    input logic      idle,
    input logic      streaming,
    input logic      failed,
    input logic      take_head,
    input logic      head_current,
    input logic      substitute,
    input logic      stream_valid,
    input logic      stream_sof,
    input logic      stream_sol,
    input logic      stream_eol
);

  // ==========================================================================
  // Core side
  // ==========================================================================
  a_in_held :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      in_valid && !in_ready && !abort |=> in_valid && $stable(
      in_data
  ) || abort)
  else $error("pa_out_fifo: quad withdrawn before it was taken");

  a_abort_drops :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) abort |-> in_ready)
  else $error("pa_out_fifo: input stalled during an abort");

  a_line_done_pushed :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      line_done |-> wvalid && wready && in_data.eol && !abort)
  else $error("pa_out_fifo: line counted without a push");

  // ==========================================================================
  // Display side
  // ==========================================================================
  a_markers_with_valid :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n)
      (stream_sof || stream_sol || stream_eol) |-> stream_valid)
  else $error("pa_out_fifo: stream marker without valid");

  a_pop_current_only :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) take_head |-> head_current)
  else $error("pa_out_fifo: entry of another frame shown");

  a_no_data_after_failure :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) failed |-> !take_head)
  else $error("pa_out_fifo: data shown after an underflow");

  a_one_source :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) !(take_head && substitute))
  else $error("pa_out_fifo: data and fallback in one clock");

  a_idle_quiet :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n)
      idle || !streaming |=> !stream_valid)
  else $error("pa_out_fifo: stream valid while idle");

endmodule
