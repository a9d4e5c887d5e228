// ============================================================================
// pa_decomp_bufs.sv : tile buffers of the decoder
// ============================================================================

module pa_decomp_bufs
  import pa_pkg::*;
#(
    localparam int unsigned BEAT_W    = $clog2(SECTORS_PER_TILE),
    localparam int unsigned TILE_BITS = TILE_BYTES * 8
) (
    input  logic                  clk,
    input  logic                  land_valid,
    input  logic                  land_sel,
    input  logic [    BEAT_W-1:0] land_beat,
    input  logic [AXI_DATA_W-1:0] land_data,
    input  logic                  d_sel,
    output logic [ TILE_BITS-1:0] d_data
);

  localparam int unsigned Buffers = 2;

  logic [TILE_BITS-1:0] buf_data[Buffers];

  always_ff @(posedge clk) begin
    if (land_valid) begin
      buf_data[land_sel][land_beat*AXI_DATA_W+:AXI_DATA_W] <= land_data;
    end
  end

  assign d_data = buf_data[d_sel];

endmodule
