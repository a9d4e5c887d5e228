// ============================================================================
// pa_tile_sched.sv : part queues and lookups to both directory halves
// ============================================================================

module pa_tile_sched
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned PART_DEPTH = 6,
    parameter int unsigned WAIT_DEPTH = 12,
    parameter int unsigned REF_W      = 5
) (
    input logic clk,
    input logic rst_n,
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
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_valid,
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_ready,
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_recent,
    input  half_addr_t                                     rtt_addr  [CACHE_HALVES][RTT_ENTRIES],
    input  seq_t                                           rtt_seq   [CACHE_HALVES][RTT_ENTRIES],
    input  logic       [       REF_W-1:0]                  rtt_refs  [CACHE_HALVES][RTT_ENTRIES],
    output logic       [CACHE_HALVES-1:0]                  allocate,
    output rtt_id_t    [CACHE_HALVES-1:0]                  victim,
    output seq_t       [CACHE_HALVES-1:0]                  miss_seq,
    output logic       [CACHE_HALVES-1:0]                  drain,
    output rtt_id_t    [CACHE_HALVES-1:0]                  drain_idx,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] push_mask,

    // ========================================================================
    // Directory lookups and pin write-back
    // ========================================================================
    output logic       [CACHE_HALVES-1:0]               req_valid,
    input  logic       [CACHE_HALVES-1:0]               req_ready,
    output logic       [CACHE_HALVES-1:0][TILE_X_W-1:0] req_tx,
    output logic       [CACHE_HALVES-1:0][TILE_Y_W-1:0] req_ty,
    output rtt_id_t    [CACHE_HALVES-1:0]               req_id,
    output seq_t       [CACHE_HALVES-1:0]               req_seq,
    input  logic       [CACHE_HALVES-1:0]               stalled,
    output logic       [CACHE_HALVES-1:0]               pin_valid,
    output half_addr_t [CACHE_HALVES-1:0]               pin_addr,
    output seq_t       [CACHE_HALVES-1:0]               pin_seq,

    // ========================================================================
    // Part results
    // ========================================================================
    input  logic                                        gather_pop,
    output logic    [CACHE_HALVES-1:0]                  result_valid,
    output logic    [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_need,
    output rtt_id_t [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_idx
);

  localparam int unsigned PartCountW = $clog2(PART_DEPTH + 1);
  localparam int unsigned WaitCountW = $clog2(WAIT_DEPTH + 1);

  typedef logic [RTT_ENTRIES-1:0] entry_mask_t;

  typedef struct packed {
    seq_t                        seq;
    tile_req_t [NUM_CH-1:0][1:0] reqs;
  } part_t;

  typedef struct packed {
    logic [NUM_CH-1:0][1:0]    need;
    rtt_id_t [NUM_CH-1:0][1:0] idx;
  } result_t;

  // ==========================================================================
  // Part queues
  // ==========================================================================
  part_t   [CACHE_HALVES-1:0] part_head;
  part_t   [CACHE_HALVES-1:0] part_next;
  logic    [CACHE_HALVES-1:0] head_load;
  logic    [CACHE_HALVES-1:0] part_done;
  logic    [CACHE_HALVES-1:0] result_in_ready;
  result_t [CACHE_HALVES-1:0] result_tail;
  result_t [CACHE_HALVES-1:0] result_head;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_part
    part_t                  part_tail;
    logic  [PartCountW-1:0] unused_part_count;
    logic  [WaitCountW-1:0] unused_result_count;

    assign part_tail.seq  = pass_seq;
    assign part_tail.reqs = pass_reqs[h];

    pa_fifo #(
        .DEPTH(PART_DEPTH),
        .WIDTH($bits(part_t))
    ) u_part (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (discard),
        .in_valid (pass_fork),
        .in_ready (part_in_ready[h]),
        .in_data  (part_tail),
        .out_valid(next_valid[h]),
        .out_ready(head_load[h]),
        .out_data (part_next[h]),
        .count    (unused_part_count)
    );

    // The part at the head completes, the one behind it may already issue
    assign head_load[h] = next_valid[h] && (!part_valid[h] || part_done[h]);

    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        part_valid[h] <= 1'b0;
      end else if (!part_valid[h] || part_done[h]) begin
        part_valid[h] <= next_valid[h];
      end
    end

    always_ff @(posedge clk) begin
      if (head_load[h]) begin
        part_head[h] <= part_next[h];
      end
    end

    pa_fifo #(
        .DEPTH(WAIT_DEPTH),
        .WIDTH($bits(result_t))
    ) u_result (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (discard),
        .in_valid (part_done[h]),
        .in_ready (result_in_ready[h]),
        .in_data  (result_tail[h]),
        .out_valid(result_valid[h]),
        .out_ready(gather_pop),
        .out_data (result_head[h]),
        .count    (unused_result_count)
    );

    assign head_reqs[h]   = part_head[h].reqs;
    assign next_reqs[h]   = part_next[h].reqs;
    assign result_need[h] = result_head[h].need;
    assign result_idx[h]  = result_head[h].idx;
  end

  // ==========================================================================
  // Miss order
  // ==========================================================================
  logic        [CACHE_HALVES-1:0] any_miss;
  logic        [CACHE_HALVES-1:0] issue_next;
  tile_req_t   [CACHE_HALVES-1:0] miss_req;
  entry_mask_t [CACHE_HALVES-1:0] used_now;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_match
    // Misses of the head go first, then those of the part behind it
    assign issue_next[h] = !(part_valid[h] && head_any_miss[h]);
    assign any_miss[h] = (part_valid[h] && head_any_miss[h]) || (next_valid[h] && next_any_miss[h]);
    assign miss_req[h] = issue_next[h] ? next_miss[h] : head_miss[h];
    assign miss_seq[h] = issue_next[h] ? part_next[h].seq : part_head[h].seq;
    assign used_now[h] = (part_valid[h] ? head_used[h] : '0) | (next_valid[h] ? next_used[h] : '0);
  end

  // ==========================================================================
  // Allocation and drain
  // ==========================================================================
  logic        [CACHE_HALVES-1:0] victim_found;
  entry_mask_t [CACHE_HALVES-1:0] idle_mask;

  always_comb begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      entry_mask_t free;
      entry_mask_t idle;
      entry_mask_t stale;
      free = ~rtt_valid[h];
      idle = '0;
      for (int e = 0; e < RTT_ENTRIES; e++) begin
        idle[e] = rtt_valid[h][e] && rtt_ready[h][e] && (rtt_refs[h][e] == '0);
      end
      idle_mask[h]    = idle;
      idle            = idle & ~used_now[h];
      stale           = idle & ~rtt_recent[h];

      victim_found[h] = 1'b0;
      victim[h]       = '0;
      for (int e = RTT_ENTRIES - 1; e >= 0; e--) begin
        if (idle[e]) begin
          victim_found[h] = 1'b1;
          victim[h]       = rtt_id_t'(e);
        end
      end
      for (int e = RTT_ENTRIES - 1; e >= 0; e--) begin
        if (stale[e]) begin
          victim[h] = rtt_id_t'(e);
        end
      end
      for (int e = RTT_ENTRIES - 1; e >= 0; e--) begin
        if (free[e]) begin
          victim_found[h] = 1'b1;
          victim[h]       = rtt_id_t'(e);
        end
      end

    end
  end

  always_comb begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      // Nothing new is issued in a half while its demand lookup replays
      part_done[h] = part_valid[h] && !discard && !stalled[h] && result_in_ready[h]
          && (!head_any_miss[h]
              || (head_one_miss[h] && allocate[h] && !issue_next[h]));
      push_mask[h] = '0;
      if (part_done[h]) begin
        push_mask[h] = head_used[h];
        if (head_any_miss[h]) begin
          push_mask[h][victim[h]] = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < 2; r++) begin
          result_tail[h].need[c][r] = part_head[h].reqs[c][r].need;
          result_tail[h].idx[c][r]  = head_hit[h][c][r] ? head_idx[h][c][r] : victim[h];
        end
      end
    end
  end

  // A stalled half hands back the entries its waiting parts do not use
  always_comb begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      drain[h]     = 1'b0;
      drain_idx[h] = '0;
      for (int e = RTT_ENTRIES - 1; e >= 0; e--) begin
        if (idle_mask[h][e] && !push_mask[h][e]) begin
          drain[h]     = stalled[h] && !allocate[h] && !discard;
          drain_idx[h] = rtt_id_t'(e);
        end
      end
    end
  end

  // ==========================================================================
  // Requests and pins
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_req
    assign req_valid[h] = !discard && !stalled[h] && any_miss[h] && victim_found[h];
    assign req_tx[h]    = miss_req[h].tx;
    assign req_ty[h]    = miss_req[h].ty;
    assign req_id[h]    = victim[h];
    assign req_seq[h]   = miss_seq[h];
    assign allocate[h]  = req_valid[h] && req_ready[h];

    always_comb begin
      pin_valid[h] = 1'b0;
      pin_addr[h]  = rtt_addr[h][victim[h]];
      pin_seq[h]   = rtt_seq[h][victim[h]];
      if (allocate[h]) begin
        pin_valid[h] = rtt_valid[h][victim[h]];
      end else if (drain[h]) begin
        pin_valid[h] = 1'b1;
        pin_addr[h]  = rtt_addr[h][drain_idx[h]];
        pin_seq[h]   = rtt_seq[h][drain_idx[h]];
      end
    end
  end

endmodule
