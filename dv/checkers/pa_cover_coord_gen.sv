// ============================================================================
// pa_cover_coord_gen.sv : cover points of the coordinate generator
// ============================================================================

module pa_cover_coord_gen (
    input logic clk,
    input logic rst_n,
    input logic out_full,
    input logic out_drain,
    input logic step_full,
    input logic step_drain,
    input logic start_held,
    input logic start_drain
);

  // ==========================================================================
  // FIFO full and drained
  // ==========================================================================
  c_coord_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_full);

  c_coord_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) out_drain);

  c_mesh_step_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) step_full);

  c_mesh_step_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) step_drain);

  // The start FIFO never holds more than one line, because the step credit
  // stops the walk first, so its full point is replaced by that stop.
  c_mesh_start_held :
  cover property (@(posedge clk) disable iff (!rst_n) start_held);

  c_mesh_start_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) start_drain);

endmodule
