// ============================================================================
// pa_ram_tiles.sv : data tiling and read hold of a macro array
// ============================================================================

module pa_ram_tiles
  import pa_ram_pkg::*;
#(
    parameter int unsigned ROWS       = 1,
    parameter int unsigned COLS       = 1,
    parameter int unsigned TILE_WIDTH = 64,
    parameter int unsigned WIDTH      = 64
) (
    input  logic                         clk,
    input  logic                         read,
    input  logic [index_width(ROWS)-1:0] row,
    input  logic [            WIDTH-1:0] wdata,
    output logic [       TILE_WIDTH-1:0] tile_wdata[COLS],
    input  logic [       TILE_WIDTH-1:0] tile_rdata[ROWS][COLS],
    output logic [            WIDTH-1:0] rdata
);

  localparam int unsigned RowBits = COLS * TILE_WIDTH;

  // ==========================================================================
  // Column split and row assembly
  // ==========================================================================
  logic [RowBits-1:0] wdata_wide;
  logic [RowBits-1:0] row_rdata  [ROWS];

  assign wdata_wide = RowBits'(wdata);

  for (genvar c = 0; c < COLS; c++) begin : g_col
    assign tile_wdata[c] = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata[r][c];
    end
  end

  // ==========================================================================
  // Read hold
  // ==========================================================================
  logic [index_width(ROWS)-1:0] read_row;
  logic                         read_pending;
  logic [            WIDTH-1:0] rdata_hold;

  // A macro output is valid only in the clock after a read, so the word is
  // held here until the next read. read_pending has no reset because it is
  // rewritten from read on every clock. It is known after the first clock
  // of reset, and rdata is undefined until the first read on the flop path
  // as well.
  always_ff @(posedge clk) begin
    read_pending <= read;
    if (read) begin
      read_row <= row;
    end
    rdata_hold <= rdata;
  end

  assign rdata = read_pending ? row_rdata[read_row][WIDTH-1:0] : rdata_hold;

endmodule
