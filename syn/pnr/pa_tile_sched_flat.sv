// ============================================================================
// pa_tile_sched_flat.sv : flat-port wrapper of the lookup scheduling
// ============================================================================

module pa_tile_sched_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned PART_DEPTH = 6,
    parameter int unsigned WAIT_DEPTH = 12,
    parameter int unsigned REF_W      = 5
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic discard,

    // ========================================================================
    // Pass fork
    // ========================================================================
    input  logic                                           pass_fork,
    input  seq_t                                           pass_seq,
    input  pass_reqs_t                                     pass_reqs,
    output logic       [CACHE_HALVES-1:0]                  part_in_ready,
    output logic       [CACHE_HALVES-1:0]                  part_valid,
    output logic       [CACHE_HALVES-1:0]                  next_valid,
    output tile_req_t  [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] head_reqs,
    output tile_req_t  [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] next_reqs,

    // ========================================================================
    // Table matches of the head and next parts
    // ========================================================================
    input logic      [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      head_used,
    input logic      [CACHE_HALVES-1:0]                       head_any_miss,
    input logic      [CACHE_HALVES-1:0]                       head_one_miss,
    input tile_req_t [CACHE_HALVES-1:0]                       head_miss,
    input logic      [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] head_hit,
    input rtt_id_t   [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] head_idx,
    input logic      [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      next_used,
    input logic      [CACHE_HALVES-1:0]                       next_any_miss,
    input tile_req_t [CACHE_HALVES-1:0]                       next_miss,

    // ========================================================================
    // Recent-tile table
    // ========================================================================
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]            rtt_valid,
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]            rtt_ready,
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]            rtt_recent,
    input  half_addr_t [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]            rtt_addr,
    input  seq_t       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]            rtt_seq,
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0][REF_W-1:0] rtt_refs,
    output logic       [CACHE_HALVES-1:0]                             allocate,
    output rtt_id_t    [CACHE_HALVES-1:0]                             victim,
    output seq_t       [CACHE_HALVES-1:0]                             miss_seq,
    output logic       [CACHE_HALVES-1:0]                             drain,
    output rtt_id_t    [CACHE_HALVES-1:0]                             drain_idx,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]            push_mask,

    // ========================================================================
    // Directory lookups and pin write-back
    // ========================================================================
    output logic       [CACHE_HALVES-1:0]               dir_req_valid,
    input  logic       [CACHE_HALVES-1:0]               dir_req_ready,
    output logic       [CACHE_HALVES-1:0][TILE_X_W-1:0] dir_req_tx,
    output logic       [CACHE_HALVES-1:0][TILE_Y_W-1:0] dir_req_ty,
    output rtt_id_t    [CACHE_HALVES-1:0]               dir_req_id,
    output seq_t       [CACHE_HALVES-1:0]               dir_req_seq,
    input  logic       [CACHE_HALVES-1:0]               dir_stalled,
    output logic       [CACHE_HALVES-1:0]               dir_pin_valid,
    output half_addr_t [CACHE_HALVES-1:0]               dir_pin_addr,
    output seq_t       [CACHE_HALVES-1:0]               dir_pin_seq,

    // ========================================================================
    // Part results
    // ========================================================================
    input  logic                                        gather_pop,
    output logic    [CACHE_HALVES-1:0]                  result_valid,
    output logic    [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_need,
    output rtt_id_t [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_idx
);

  half_addr_t             addr_entry[CACHE_HALVES][RTT_ENTRIES];
  seq_t                   seq_entry [CACHE_HALVES][RTT_ENTRIES];
  logic       [REF_W-1:0] refs_entry[CACHE_HALVES][RTT_ENTRIES];

  // ==========================================================================
  // Port ties
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    for (genvar e = 0; e < RTT_ENTRIES; e++) begin : g_entry
      assign addr_entry[h][e] = rtt_addr[h][e];
      assign seq_entry[h][e]  = rtt_seq[h][e];
      assign refs_entry[h][e] = rtt_refs[h][e];
    end
  end

  // ==========================================================================
  // Lookup scheduling
  // ==========================================================================
  pa_tile_sched #(
      .PART_DEPTH(PART_DEPTH),
      .WAIT_DEPTH(WAIT_DEPTH),
      .REF_W     (REF_W)
  ) u_sched (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .discard      (discard),
      .pass_fork    (pass_fork),
      .pass_seq     (pass_seq),
      .pass_reqs    (pass_reqs),
      .part_in_ready(part_in_ready),
      .part_valid   (part_valid),
      .next_valid   (next_valid),
      .head_reqs    (head_reqs),
      .next_reqs    (next_reqs),
      .head_used    (head_used),
      .head_any_miss(head_any_miss),
      .head_one_miss(head_one_miss),
      .head_miss    (head_miss),
      .head_hit     (head_hit),
      .head_idx     (head_idx),
      .next_used    (next_used),
      .next_any_miss(next_any_miss),
      .next_miss    (next_miss),
      .rtt_valid    (rtt_valid),
      .rtt_ready    (rtt_ready),
      .rtt_recent   (rtt_recent),
      .rtt_addr     (addr_entry),
      .rtt_seq      (seq_entry),
      .rtt_refs     (refs_entry),
      .allocate     (allocate),
      .victim       (victim),
      .miss_seq     (miss_seq),
      .drain        (drain),
      .drain_idx    (drain_idx),
      .push_mask    (push_mask),
      .req_valid    (dir_req_valid),
      .req_ready    (dir_req_ready),
      .req_tx       (dir_req_tx),
      .req_ty       (dir_req_ty),
      .req_id       (dir_req_id),
      .req_seq      (dir_req_seq),
      .stalled      (dir_stalled),
      .pin_valid    (dir_pin_valid),
      .pin_addr     (dir_pin_addr),
      .pin_seq      (dir_pin_seq),
      .gather_pop   (gather_pop),
      .result_valid (result_valid),
      .result_need  (result_need),
      .result_idx   (result_idx)
  );

endmodule
