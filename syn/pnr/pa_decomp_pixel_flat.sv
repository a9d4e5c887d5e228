// ============================================================================
// pa_decomp_pixel_flat.sv : flat-port wrapper of one decoder pixel unpack
// ============================================================================

// The eight unpacks of a row are one module with the column as a port, so
// one of them stands for all.
module pa_decomp_pixel_flat
  import pa_pkg::*;
#(
    localparam int unsigned COL_W    = $clog2(TILE_DIM),
    localparam int unsigned SUM_W    = $clog2(NUM_CH * BPR_WIDTH_MAX + 1),
    localparam int unsigned WINDOW_W = TILE_DIM * NUM_CH * BPR_WIDTH_MAX
) (
    input logic clk_core,

    input  logic [   COL_W-1:0]           col,
    input  logic [   SUM_W-1:0]           sum,
    input  logic [  NUM_CH-1:0][     3:0] width,
    input  logic [  NUM_CH-1:0][CH_W-1:0] base,
    input  logic [WINDOW_W-1:0]           window,
    output logic [  NUM_CH-1:0][CH_W-1:0] pixel
);

  // ==========================================================================
  // Pixel unpack
  // ==========================================================================
  pa_decomp_pixel u_pixel (
      .col   (col),
      .sum   (sum),
      .width (width),
      .base  (base),
      .window(window),
      .pixel (pixel)
  );

endmodule
