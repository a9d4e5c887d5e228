// ============================================================================
// pa_cover_out_fifo.sv : cover points of the output FIFO
// ============================================================================

module pa_cover_out_fifo (
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_disp,
    input logic rst_disp_n,
    input logic w_active,
    input logic wready,
    input logic rvalid,
    input logic rready,
    input logic underflow
);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  c_out_fifo_full :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) w_active && !wready);

  c_out_fifo_empty :
  cover property (@(posedge clk_disp) disable iff (!rst_disp_n) rvalid && rready ##1 !rvalid);

  c_out_fifo_underflow :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) underflow);

endmodule
