// ============================================================================
// pa_decomp_bufs_flat.sv : flat-port wrapper of the decoder tile buffers
// ============================================================================

module pa_decomp_bufs_flat
  import pa_pkg::*;
#(
    localparam int unsigned BEAT_W    = $clog2(SECTORS_PER_TILE),
    localparam int unsigned TILE_BITS = TILE_BYTES * 8
) (
    input  logic                  clk_core,
    input  logic                  land_valid,
    input  logic                  land_sel,
    input  logic [    BEAT_W-1:0] land_beat,
    input  logic [AXI_DATA_W-1:0] land_data,
    input  logic                  d_sel,
    output logic [ TILE_BITS-1:0] d_data
);

  // ==========================================================================
  // Tile buffers
  // ==========================================================================
  pa_decomp_bufs u_bufs (
      .clk       (clk_core),
      .land_valid(land_valid),
      .land_sel  (land_sel),
      .land_beat (land_beat),
      .land_data (land_data),
      .d_sel     (d_sel),
      .d_data    (d_data)
  );

endmodule
