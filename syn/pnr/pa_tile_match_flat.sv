// ============================================================================
// pa_tile_match_flat.sv : flat-port wrapper of one part's table match
// ============================================================================

module pa_tile_match_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    // The match is combinational. The clock port carries the I/O constraints.
    input logic clk_core,

    // ========================================================================
    // Part requests and table tags
    // ========================================================================
    input tile_req_t [     NUM_CH-1:0][         1:0] reqs,
    input logic      [RTT_ENTRIES-1:0]               valid,
    input logic      [RTT_ENTRIES-1:0][TILE_X_W-1:0] tx,
    input logic      [RTT_ENTRIES-1:0][TILE_Y_W-1:0] ty,

    // ========================================================================
    // Match result
    // ========================================================================
    output logic      [RTT_ENTRIES-1:0]      used,
    output logic                             any_miss,
    output logic                             one_miss,
    output tile_req_t                        miss,
    output logic      [     NUM_CH-1:0][1:0] hit,
    output rtt_id_t   [     NUM_CH-1:0][1:0] idx
);

  logic [TILE_X_W-1:0] tx_entry[RTT_ENTRIES];
  logic [TILE_Y_W-1:0] ty_entry[RTT_ENTRIES];

  // ==========================================================================
  // Port ties
  // ==========================================================================
  for (genvar e = 0; e < RTT_ENTRIES; e++) begin : g_entry
    assign tx_entry[e] = tx[e];
    assign ty_entry[e] = ty[e];
  end

  // ==========================================================================
  // Table match
  // ==========================================================================
  pa_tile_match u_match (
      .reqs    (reqs),
      .valid   (valid),
      .tx      (tx_entry),
      .ty      (ty_entry),
      .used    (used),
      .any_miss(any_miss),
      .one_miss(one_miss),
      .miss    (miss),
      .hit     (hit),
      .idx     (idx)
  );

endmodule
