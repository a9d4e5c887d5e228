// ============================================================================
// pa_tile_lookup.sv : demand lookup, recent-tile table and record build
// ============================================================================

module pa_tile_lookup
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           pa_frame_if.unit                      frame,
    input  logic                 [SRC_DIM_W-1:0] src_width,
    input  logic                 [SRC_DIM_W-1:0] src_height,
    input  logic                                 border_mode,
           pa_quad_if.dst                        quad_in,
           pa_dir_if.lookup                      dir,
           pa_fill_done_if.cache                 fill,
           pa_rec_if.src                         rec_out,
    output logic                                 cnt_lookup_stall,
    output logic                                 busy
);

  localparam int unsigned WaitDepth = 12;
  localparam int unsigned PartDepth = 6;
  localparam int unsigned RefW = $clog2(PartDepth + WaitDepth + 1);
  localparam int unsigned HalfReqs = NUM_CH * 2;
  localparam int unsigned QuadTiles = CACHE_HALVES * HalfReqs;

  logic discard;

  assign discard = frame.flush || frame.abort;

  // ==========================================================================
  // Window stage
  // ==========================================================================
  pa_pass_if pass ();
  logic window_busy;

  pa_tile_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame      (frame),
      .src_width  (src_width),
      .src_height (src_height),
      .border_mode(border_mode),
      .quad_in    (quad_in),
      .pass_out   (pass),
      .busy       (window_busy)
  );

  assign cnt_lookup_stall = quad_in.valid && !quad_in.ready && !discard;

  // ==========================================================================
  // Recent-tile table
  // ==========================================================================
  ticket_t                                        completed;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_valid;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_ready;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_pending;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_recent;
  logic       [    TILE_X_W-1:0]                  rtt_tx      [CACHE_HALVES][RTT_ENTRIES];
  logic       [    TILE_Y_W-1:0]                  rtt_ty      [CACHE_HALVES][RTT_ENTRIES];
  half_addr_t                                     rtt_addr    [CACHE_HALVES][RTT_ENTRIES];
  ticket_t                                        rtt_ticket  [CACHE_HALVES][RTT_ENTRIES];
  seq_t                                           rtt_seq     [CACHE_HALVES][RTT_ENTRIES];
  logic       [        RefW-1:0]                  rtt_refs    [CACHE_HALVES][RTT_ENTRIES];

  logic       [CACHE_HALVES-1:0]                  allocate;
  rtt_id_t    [CACHE_HALVES-1:0]                  victim;
  seq_t       [CACHE_HALVES-1:0]                  miss_seq;
  logic       [CACHE_HALVES-1:0]                  drain;
  rtt_id_t    [CACHE_HALVES-1:0]                  drain_idx;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] push_mask;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] pop_mask;
  seq_t                                           wait_seq;

  pa_tile_rtt #(
      .REF_W(RefW)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (frame.flush),
      .discard    (discard),
      .done_valid (fill.done_valid),
      .issued     (dir.issued),
      .allocate   (allocate),
      .victim     (victim),
      .req_tx     (dir.req_tx),
      .req_ty     (dir.req_ty),
      .miss_seq   (miss_seq),
      .drain      (drain),
      .drain_idx  (drain_idx),
      .push_mask  (push_mask),
      .pop_mask   (pop_mask),
      .pop_seq    (wait_seq),
      .rsp_valid  (dir.rsp_valid),
      .rsp_id     (dir.rsp_id),
      .rsp_addr   (dir.rsp_addr),
      .rsp_ticket (dir.rsp_ticket),
      .rsp_pending(dir.rsp_pending),
      .completed  (completed),
      .rtt_valid  (rtt_valid),
      .rtt_ready  (rtt_ready),
      .rtt_pending(rtt_pending),
      .rtt_recent (rtt_recent),
      .rtt_tx     (rtt_tx),
      .rtt_ty     (rtt_ty),
      .rtt_addr   (rtt_addr),
      .rtt_ticket (rtt_ticket),
      .rtt_seq    (rtt_seq),
      .rtt_refs   (rtt_refs)
  );

  // ==========================================================================
  // Fork
  // ==========================================================================
  logic pass_fork;
  logic [CACHE_HALVES-1:0] part_in_ready;
  logic wait_in_ready;

  assign pass.ready = rst_n && !discard && wait_in_ready && (&part_in_ready);
  assign pass_fork  = pass.valid && pass.ready;

  // ==========================================================================
  // Table match of each part
  // ==========================================================================
  tile_req_t [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] head_reqs;
  tile_req_t [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] next_reqs;
  logic      [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      head_used;
  logic      [CACHE_HALVES-1:0]                       head_any_miss;
  logic      [CACHE_HALVES-1:0]                       head_one_miss;
  tile_req_t [CACHE_HALVES-1:0]                       head_miss;
  logic      [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] head_hit;
  rtt_id_t   [CACHE_HALVES-1:0][     NUM_CH-1:0][1:0] head_idx;
  logic      [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]      next_used;
  logic      [CACHE_HALVES-1:0]                       next_any_miss;
  tile_req_t [CACHE_HALVES-1:0]                       next_miss;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_match
    logic                      unused_next_one_miss;
    logic    [NUM_CH-1:0][1:0] unused_next_hit;
    rtt_id_t [NUM_CH-1:0][1:0] unused_next_idx;

    pa_tile_match u_head (
        .reqs    (head_reqs[h]),
        .valid   (rtt_valid[h]),
        .tx      (rtt_tx[h]),
        .ty      (rtt_ty[h]),
        .used    (head_used[h]),
        .any_miss(head_any_miss[h]),
        .one_miss(head_one_miss[h]),
        .miss    (head_miss[h]),
        .hit     (head_hit[h]),
        .idx     (head_idx[h])
    );

    pa_tile_match u_next (
        .reqs    (next_reqs[h]),
        .valid   (rtt_valid[h]),
        .tx      (rtt_tx[h]),
        .ty      (rtt_ty[h]),
        .used    (next_used[h]),
        .any_miss(next_any_miss[h]),
        .one_miss(unused_next_one_miss),
        .miss    (next_miss[h]),
        .hit     (unused_next_hit),
        .idx     (unused_next_idx)
    );
  end

  // ==========================================================================
  // Lookups to the directory halves
  // ==========================================================================
  logic                                        gather_pop;
  logic    [CACHE_HALVES-1:0]                  part_valid;
  logic    [CACHE_HALVES-1:0]                  next_valid;
  logic    [CACHE_HALVES-1:0]                  result_valid;
  logic    [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_need;
  rtt_id_t [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_idx;

  pa_tile_sched #(
      .PART_DEPTH(PartDepth),
      .WAIT_DEPTH(WaitDepth),
      .REF_W     (RefW)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .discard      (discard),
      .pass_fork    (pass_fork),
      .pass_seq     (pass.data.seq),
      .pass_reqs    (pass.data.reqs),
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
      .rtt_addr     (rtt_addr),
      .rtt_seq      (rtt_seq),
      .rtt_refs     (rtt_refs),
      .allocate     (allocate),
      .victim       (victim),
      .miss_seq     (miss_seq),
      .drain        (drain),
      .drain_idx    (drain_idx),
      .push_mask    (push_mask),
      .req_valid    (dir.req_valid),
      .req_ready    (dir.req_ready),
      .req_tx       (dir.req_tx),
      .req_ty       (dir.req_ty),
      .req_id       (dir.req_id),
      .req_seq      (dir.req_seq),
      .stalled      (dir.stalled),
      .pin_valid    (dir.pin_valid),
      .pin_addr     (dir.pin_addr),
      .pin_seq      (dir.pin_seq),
      .gather_pop   (gather_pop),
      .result_valid (result_valid),
      .result_need  (result_need),
      .result_idx   (result_idx)
  );

  assign dir.epoch = {pass.data.rec.line, pass.data.rec.qx};

  // ==========================================================================
  // Record gather
  // ==========================================================================
  logic                      wait_valid;
  logic                      build_ready;
  quad_rec_t                 gather_rec;
  logic      [QuadTiles-1:0] gather_pending;
  ticket_t   [QuadTiles-1:0] gather_ticket;
  ticket_t   [QuadTiles-1:0] gather_distance;

  pa_tile_gather #(
      .WAIT_DEPTH(WaitDepth),
      .QUAD_TILES(QuadTiles)
  ) u_gather (
      .clk            (clk),
      .rst_n          (rst_n),
      .discard        (discard),
      .pass_fork      (pass_fork),
      .pass_seq       (pass.data.seq),
      .pass_rec       (pass.data.rec),
      .wait_in_ready  (wait_in_ready),
      .wait_valid     (wait_valid),
      .wait_seq       (wait_seq),
      .result_valid   (result_valid),
      .result_need    (result_need),
      .result_idx     (result_idx),
      .rtt_ready      (rtt_ready),
      .rtt_pending    (rtt_pending),
      .rtt_addr       (rtt_addr),
      .rtt_ticket     (rtt_ticket),
      .completed      (completed),
      .issued         (dir.issued),
      .build_ready    (build_ready),
      .gather_pop     (gather_pop),
      .pop_mask       (pop_mask),
      .gather_rec     (gather_rec),
      .gather_pending (gather_pending),
      .gather_ticket  (gather_ticket),
      .gather_distance(gather_distance)
  );

  // ==========================================================================
  // Record output
  // ==========================================================================
  logic build_valid;
  logic out_valid;

  pa_tile_record #(
      .QUAD_TILES(QuadTiles)
  ) u_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .discard        (discard),
      .gather_pop     (gather_pop),
      .gather_rec     (gather_rec),
      .gather_pending (gather_pending),
      .gather_ticket  (gather_ticket),
      .gather_distance(gather_distance),
      .build_ready    (build_ready),
      .build_valid    (build_valid),
      .out_valid      (out_valid),
      .rec_valid      (rec_out.valid),
      .rec_ready      (rec_out.ready),
      .rec_data       (rec_out.data)
  );

  assign busy = window_busy || pass.valid || wait_valid || build_valid || out_valid
      || (|part_valid) || (|next_valid);

endmodule
