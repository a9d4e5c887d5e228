// ============================================================================
// pa_cover_compositor.sv : cover points of the compositor
// ============================================================================

module pa_cover_compositor
  import pa_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input dither_e               dither,
    input logic                  quad_out,
    input logic                  blend,
    input logic [NUM_LAYERS-1:0] covered,
    input logic [NUM_LAYERS-1:0] layer_missing,
    input logic                  skid_full,
    input logic                  skid_drain
);

  // ==========================================================================
  // Dither depth
  // ==========================================================================
  c_dither_10 :
  cover property (@(posedge clk) disable iff (!rst_n) quad_out && dither == DITHER_10);

  c_dither_8 :
  cover property (@(posedge clk) disable iff (!rst_n) quad_out && dither == DITHER_8);

  c_dither_6 :
  cover property (@(posedge clk) disable iff (!rst_n) quad_out && dither == DITHER_6);

  // ==========================================================================
  // Layers
  // ==========================================================================
  c_layers_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) blend && $countones(covered) >= 2);

  // A covered quad whose layer FIFO is empty stalls the compositor
  c_layer_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) layer_missing != '0);

  // ==========================================================================
  // Skid FIFO
  // ==========================================================================
  c_skid_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) skid_full);

  c_skid_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) skid_drain);

endmodule
