// ============================================================================
// pa_cover_eye.sv : cover points of the eye pipeline
// ============================================================================

module pa_cover_eye
  import pa_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  blend,
    input logic [NUM_LAYERS-1:0] covered,
    input logic [  OUT_QX_W-1:0] qx,
    input logic [   OUT_Y_W-1:0] line,
    input logic                  eol,
    input logic [   OUT_Y_W-1:0] vact,
    input logic                  scan_full,
    input logic                  scan_drain
);

  // ==========================================================================
  // Layers at the edges of the active area
  // ==========================================================================
  logic layered;

  assign layered = blend && covered != '0;

  c_layer_left_edge :
  cover property (@(posedge clk) disable iff (!rst_n) layered && qx == '0);

  c_layer_right_edge :
  cover property (@(posedge clk) disable iff (!rst_n) layered && eol);

  c_layer_top_edge :
  cover property (@(posedge clk) disable iff (!rst_n) layered && line == '0);

  c_layer_bottom_edge :
  cover property (@(posedge clk) disable iff (!rst_n) layered && line == vact - 1'b1);

  // ==========================================================================
  // Scan-ahead request FIFO
  // ==========================================================================
  c_scan_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) scan_full);

  c_scan_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) scan_drain);

endmodule
