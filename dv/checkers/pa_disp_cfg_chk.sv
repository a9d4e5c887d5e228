// ============================================================================
// pa_disp_cfg_chk.sv : display timing geometry held while running
// ============================================================================

module pa_disp_cfg_chk
  import pa_pkg::*;
(
    input logic               clk_disp,
    input logic               rst_disp_n,
    input logic               running,
    input logic [OUT_Y_W-1:0] active_lines,
    input logic [ VTOT_W-1:0] blank_lines,
    input logic [ HTOT_W-1:0] last_clock,
    input logic [ VTOT_W-1:0] last_line,
    input logic [ HTOT_W-1:0] last_active,
    input logic [ HTOT_W-1:0] latch_clock,
    input logic [ VTOT_W-1:0] latch_back
);

  // The geometry comes from core registers without a synchronizer, so it
  // may change only while the timing is stopped.
  a_geometry_held :
  assert property (@(posedge clk_disp) disable iff (!rst_disp_n) running && $past(
      running
  ) |-> $stable(
      active_lines
  ) && $stable(
      blank_lines
  ) && $stable(
      last_clock
  ) && $stable(
      last_line
  ) && $stable(
      last_active
  ) && $stable(
      latch_clock
  ) && $stable(
      latch_back
  ))
  else $error("pa_disp_timing: display geometry changed while the timing runs");

endmodule
