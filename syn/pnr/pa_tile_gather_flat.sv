// ============================================================================
// pa_tile_gather_flat.sv : flat-port wrapper of the lookup record gather
// ============================================================================

module pa_tile_gather_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned WAIT_DEPTH = 12,
    parameter int unsigned QUAD_TILES = 12
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic discard,

    // ========================================================================
    // Waiting records
    // ========================================================================
    input  logic      pass_fork,
    input  seq_t      pass_seq,
    input  quad_rec_t pass_rec,
    output logic      wait_in_ready,
    output logic      wait_valid,
    output seq_t      wait_seq,

    // ========================================================================
    // Part results and table entries
    // ========================================================================
    input logic       [CACHE_HALVES-1:0]                       result_valid,
    input logic       [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] result_need,
    input rtt_id_t    [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] result_idx,
    input logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      rtt_ready,
    input logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      rtt_pending,
    input half_addr_t [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      rtt_addr,
    input ticket_t    [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      rtt_ticket,
    input ticket_t                                             completed,
    input ticket_t                                             dir_issued,

    // ========================================================================
    // Gathered record
    // ========================================================================
    input  logic                                          build_ready,
    output logic                                          gather_pop,
    output logic      [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] pop_mask,
    output quad_rec_t                                     gather_rec,
    output logic      [  QUAD_TILES-1:0]                  gather_pending,
    output ticket_t   [  QUAD_TILES-1:0]                  gather_ticket,
    output ticket_t   [  QUAD_TILES-1:0]                  gather_distance
);

  half_addr_t addr_entry  [CACHE_HALVES][RTT_ENTRIES];
  ticket_t    ticket_entry[CACHE_HALVES][RTT_ENTRIES];

  // ==========================================================================
  // Port ties
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    for (genvar e = 0; e < RTT_ENTRIES; e++) begin : g_entry
      assign addr_entry[h][e]   = rtt_addr[h][e];
      assign ticket_entry[h][e] = rtt_ticket[h][e];
    end
  end

  // ==========================================================================
  // Record gather
  // ==========================================================================
  pa_tile_gather #(
      .WAIT_DEPTH(WAIT_DEPTH),
      .QUAD_TILES(QUAD_TILES)
  ) u_gather (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .discard        (discard),
      .pass_fork      (pass_fork),
      .pass_seq       (pass_seq),
      .pass_rec       (pass_rec),
      .wait_in_ready  (wait_in_ready),
      .wait_valid     (wait_valid),
      .wait_seq       (wait_seq),
      .result_valid   (result_valid),
      .result_need    (result_need),
      .result_idx     (result_idx),
      .rtt_ready      (rtt_ready),
      .rtt_pending    (rtt_pending),
      .rtt_addr       (addr_entry),
      .rtt_ticket     (ticket_entry),
      .completed      (completed),
      .issued         (dir_issued),
      .build_ready    (build_ready),
      .gather_pop     (gather_pop),
      .pop_mask       (pop_mask),
      .gather_rec     (gather_rec),
      .gather_pending (gather_pending),
      .gather_ticket  (gather_ticket),
      .gather_distance(gather_distance)
  );

endmodule
