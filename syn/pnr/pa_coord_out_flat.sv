// ============================================================================
// pa_coord_out_flat.sv : output staging and FIFO of the coordinates
// ============================================================================

module pa_coord_out_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control
    // ========================================================================
    input logic               frame_flush,
    input logic               frame_abort,
    input logic [OUT_Y_W-1:0] lines,

    // ========================================================================
    // Sums and their quad fields
    // ========================================================================
    input logic                                   push,
    input logic   [          FRAME_NUM_W-1:0]     sum_frame,
    input logic   [              OUT_Y_W-1:0]     sum_line,
    input logic   [             OUT_QX_W-1:0]     sum_qx,
    input logic                                   sum_sof,
    input logic                                   sum_eol,
    input coord_t [QUAD_PIX-1:0][NUM_CH-1:0]      coord,
    input logic   [             QUAD_PIX-1:0]     oor,

    // ========================================================================
    // Coordinate quads
    // ========================================================================
    output logic              quad_valid,
    input  logic              quad_ready,
    output quad_coord_t       quad_data,
    output logic        [5:0] out_count,
    output logic              frame_coord_done
);

  // ==========================================================================
  // Output staging
  // ==========================================================================
  pa_coord_out u_out (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .flush    (frame_flush),
      .abort    (frame_abort),
      .lines    (lines),
      .push     (push),
      .sum_frame(sum_frame),
      .sum_line (sum_line),
      .sum_qx   (sum_qx),
      .sum_sof  (sum_sof),
      .sum_eol  (sum_eol),
      .coord    (coord),
      .oor      (oor),
      .out_valid(quad_valid),
      .out_ready(quad_ready),
      .out_data (quad_data),
      .count    (out_count),
      .done     (frame_coord_done)
  );

endmodule
