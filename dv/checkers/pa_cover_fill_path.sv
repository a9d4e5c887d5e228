// ============================================================================
// pa_cover_fill_path.sv : cover points of the AXI engine and fill ring
// ============================================================================

module pa_cover_fill_path (
    input logic clk,
    input logic rst_n,
    input logic ar_full,
    input logic ar_drain,
    input logic ring_full,
    input logic ring_drain
);

  // ==========================================================================
  // FIFO full and drained
  // ==========================================================================
  c_ar_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) ar_full);

  c_ar_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) ar_drain);

  c_fill_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full);

  c_fill_ring_empty :
  cover property (@(posedge clk) disable iff (!rst_n) ring_drain);

endmodule
