// ============================================================================
// pa_decomp_row_flat.sv : flat-port wrapper of the decoder row extract
// ============================================================================

module pa_decomp_row_flat
  import pa_pkg::*;
#(
    localparam int unsigned ROW_W     = $clog2(TILE_DIM),
    localparam int unsigned OFFSET_W  = $clog2(TILE_BYTES),
    localparam int unsigned TILE_BITS = TILE_BYTES * 8,
    localparam int unsigned WINDOW_W  = TILE_DIM * NUM_CH * BPR_WIDTH_MAX
) (
    input logic clk_core,

    input  logic [TILE_BITS-1:0]                         d_data,
    input  logic [    ROW_W-1:0]                         d_row,
    input  logic [ OFFSET_W-1:0]                         d_offset,
    output logic [   NUM_CH-1:0][TILE_DIM-1:0][CH_W-1:0] raw_row,
    output logic [ WINDOW_W-1:0]                         window
);

  // ==========================================================================
  // Row extract
  // ==========================================================================
  pa_decomp_row u_row (
      .d_data  (d_data),
      .d_row   (d_row),
      .d_offset(d_offset),
      .raw_row (raw_row),
      .window  (window)
  );

endmodule
