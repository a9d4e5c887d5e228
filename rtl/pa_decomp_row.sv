// ============================================================================
// pa_decomp_row.sv : row extract of the decoder
// ============================================================================

module pa_decomp_row
  import pa_pkg::*;
#(
    localparam int unsigned ROW_W     = $clog2(TILE_DIM),
    localparam int unsigned OFFSET_W  = $clog2(TILE_BYTES),
    localparam int unsigned TILE_BITS = TILE_BYTES * 8,
    localparam int unsigned WINDOW_W  = TILE_DIM * NUM_CH * BPR_WIDTH_MAX
) (
    input  logic [TILE_BITS-1:0]                         d_data,
    input  logic [    ROW_W-1:0]                         d_row,
    input  logic [ OFFSET_W-1:0]                         d_offset,
    output logic [   NUM_CH-1:0][TILE_DIM-1:0][CH_W-1:0] raw_row,
    output logic [ WINDOW_W-1:0]                         window
);

  localparam int unsigned WordBits = 32;
  localparam int unsigned Beats = TILE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned BeatShift = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BeatW = OFFSET_W - BeatShift;

  // Raw row: one beat, eight pixel words
  always_comb begin
    logic [AXI_DATA_W-1:0] beat;
    beat = d_data[d_row*AXI_DATA_W+:AXI_DATA_W];
    for (int col = 0; col < TILE_DIM; col++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        raw_row[c][col] = beat[col*WordBits+c*CH_W+:CH_W];
      end
    end
  end

  // Residual row window
  // A residual row starts on a byte boundary and spans at most two beats.
  // Past the last beat the window reads zeros.
  logic [       BeatW-1:0] start_beat;
  logic [   BeatShift-1:0] start_byte;
  logic [2*AXI_DATA_W-1:0] pair;

  assign start_beat = d_offset[OFFSET_W-1:BeatShift];
  assign start_byte = d_offset[BeatShift-1:0];

  always_comb begin
    pair = '0;
    pair[AXI_DATA_W-1:0] = d_data[start_beat*AXI_DATA_W+:AXI_DATA_W];
    if (start_beat != BeatW'(Beats - 1)) begin
      pair[2*AXI_DATA_W-1:AXI_DATA_W] = d_data[(int'(start_beat)+1)*AXI_DATA_W+:AXI_DATA_W];
    end
  end

  assign window = WINDOW_W'(pair >> {start_byte, 3'b000});

endmodule
