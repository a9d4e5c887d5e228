// ============================================================================
// pa_tile_dir_fill_flat.sv : flat-port wrapper of the directory fill merge
// ============================================================================

module pa_tile_dir_fill_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    localparam int unsigned FILL_DEPTH   = 4,
    localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1)
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic flush,
    input logic abort,

    // ========================================================================
    // Allocations of the halves
    // ========================================================================
    input  logic      [CACHE_HALVES-1:0]                   alloc,
    input  fill_req_t [CACHE_HALVES-1:0]                   alloc_fill,
    output logic      [CACHE_HALVES-1:0]                   fill_room,
    output logic      [CACHE_HALVES-1:0][FILL_COUNT_W-1:0] fill_count,

    // ========================================================================
    // Merged requests
    // ========================================================================
    output logic      fill_req_valid,
    input  logic      fill_req_ready,
    output fill_req_t fill_req_data,
    output logic      busy
);

  // ==========================================================================
  // Fill-request merge
  // ==========================================================================
  pa_tile_dir_fill #(
      .FILL_DEPTH(FILL_DEPTH)
  ) u_fill (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .flush     (flush),
      .abort     (abort),
      .alloc     (alloc),
      .alloc_fill(alloc_fill),
      .fill_room (fill_room),
      .fill_count(fill_count),
      .req_valid (fill_req_valid),
      .req_ready (fill_req_ready),
      .req_data  (fill_req_data),
      .busy      (busy)
  );

endmodule
