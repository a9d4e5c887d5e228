// ============================================================================
// pa_cover_layer_fetch.sv : cover points of the layer fetch
// ============================================================================

module pa_cover_layer_fetch
  import pa_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_LAYERS-1:0] fifo_full,
    input logic [NUM_LAYERS-1:0] out_full,
    input logic [NUM_LAYERS-1:0] out_drain
);

  // ==========================================================================
  // FIFO full and drained
  // ==========================================================================
  // A layer FIFO counts as full when its next read finds no room
  c_layer_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full != '0);

  c_layer_out_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_full != '0);

  c_layer_out_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) out_drain != '0);

endmodule
