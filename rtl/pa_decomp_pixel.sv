// ============================================================================
// pa_decomp_pixel.sv : base-plus-residual unpack of one pixel of a row
// ============================================================================

module pa_decomp_pixel
  import pa_pkg::*;
#(
    localparam int unsigned COL_W    = $clog2(TILE_DIM),
    localparam int unsigned SUM_W    = $clog2(NUM_CH * BPR_WIDTH_MAX + 1),
    localparam int unsigned WINDOW_W = TILE_DIM * NUM_CH * BPR_WIDTH_MAX
) (
    // A port rather than a parameter, so that the eight unpacks of a row are
    // one module
    input  logic [   COL_W-1:0]           col,
    input  logic [   SUM_W-1:0]           sum,
    input  logic [  NUM_CH-1:0][     3:0] width,
    input  logic [  NUM_CH-1:0][CH_W-1:0] base,
    input  logic [WINDOW_W-1:0]           window,
    output logic [  NUM_CH-1:0][CH_W-1:0] pixel
);

  localparam int unsigned BitPosWidth = $clog2(WINDOW_W);

  always_comb begin
    logic [BitPosWidth-1:0] pixel_pos;
    logic [BitPosWidth-1:0] field_pos;
    logic [       CH_W-1:0] mask;
    logic [       CH_W-1:0] residual;
    pixel_pos = BitPosWidth'(col) * BitPosWidth'(sum);
    field_pos = pixel_pos;
    for (int c = 0; c < NUM_CH; c++) begin
      mask      = (CH_W'(1) << width[c]) - 1'b1;
      residual  = CH_W'(window >> field_pos) & mask;
      pixel[c]  = base[c] + residual;
      field_pos = field_pos + BitPosWidth'(width[c]);
    end
  end

endmodule
