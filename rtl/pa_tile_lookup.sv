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
  localparam int unsigned PartCountW = $clog2(PartDepth + 1);
  localparam int unsigned WaitCountW = $clog2(WaitDepth + 1);
  localparam int unsigned RefW = $clog2(PartDepth + WaitDepth + 1);
  localparam int unsigned HalfReqs = NUM_CH * 2;
  localparam int unsigned QuadTiles = CACHE_HALVES * HalfReqs;

  typedef logic [RTT_ENTRIES-1:0] entry_mask_t;

  // A pass is forked into one part per half, which meet again in order
  // at the record gather.
  typedef struct packed {
    seq_t      seq;
    quad_rec_t rec;
  } wait_t;

  typedef struct packed {
    seq_t                        seq;
    tile_req_t [NUM_CH-1:0][1:0] reqs;
  } part_t;

  typedef struct packed {
    logic [NUM_CH-1:0][1:0]    need;
    rtt_id_t [NUM_CH-1:0][1:0] idx;
  } result_t;

  logic                   discard;
  wait_t                  wait_tail;
  wait_t                  wait_head;
  logic                   wait_valid;
  logic  [WaitCountW-1:0] unused_wait_count;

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
  // Ticket completion
  // ==========================================================================
  ticket_t completed;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      completed <= '0;
    end else if (fill.done_valid) begin
      completed <= completed + 1'b1;
    end
  end

  // ==========================================================================
  // Recent-tile table
  // ==========================================================================
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_valid;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_ready;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_pending;
  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_recent;
  logic       [    TILE_X_W-1:0]                  rtt_tx          [CACHE_HALVES][RTT_ENTRIES];
  logic       [    TILE_Y_W-1:0]                  rtt_ty          [CACHE_HALVES][RTT_ENTRIES];
  half_addr_t                                     rtt_addr        [CACHE_HALVES][RTT_ENTRIES];
  ticket_t                                        rtt_ticket      [CACHE_HALVES][RTT_ENTRIES];
  seq_t                                           rtt_seq         [CACHE_HALVES][RTT_ENTRIES];
  logic       [        RefW-1:0]                  rtt_refs        [CACHE_HALVES][RTT_ENTRIES];

  // ==========================================================================
  // Fork
  // ==========================================================================
  logic                                           pass_fork;
  logic       [CACHE_HALVES-1:0]                  part_in_ready;
  logic       [CACHE_HALVES-1:0]                  part_valid;
  part_t      [CACHE_HALVES-1:0]                  part_head;
  logic       [CACHE_HALVES-1:0]                  next_valid;
  part_t      [CACHE_HALVES-1:0]                  part_next;
  logic       [CACHE_HALVES-1:0]                  head_load;
  logic       [CACHE_HALVES-1:0]                  part_done;
  logic       [CACHE_HALVES-1:0]                  result_in_ready;
  logic       [CACHE_HALVES-1:0]                  result_valid;
  result_t    [CACHE_HALVES-1:0]                  result_tail;
  result_t    [CACHE_HALVES-1:0]                  result_head;
  logic                                           wait_in_ready;
  logic                                           gather_pop;

  assign pass.ready = rst_n && !discard && wait_in_ready && (&part_in_ready);
  assign pass_fork = pass.valid && pass.ready;

  assign wait_tail.seq = pass.data.seq;
  assign wait_tail.rec = pass.data.rec;

  pa_fifo #(
      .DEPTH(WaitDepth),
      .WIDTH($bits(wait_t))
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (pass_fork),
      .in_ready (wait_in_ready),
      .in_data  (wait_tail),
      .out_valid(wait_valid),
      .out_ready(gather_pop),
      .out_data (wait_head),
      .count    (unused_wait_count)
  );

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_part
    part_t                  part_tail;
    logic  [PartCountW-1:0] unused_part_count;
    logic  [WaitCountW-1:0] unused_result_count;

    assign part_tail.seq  = pass.data.seq;
    assign part_tail.reqs = pass.data.reqs[h];

    pa_fifo #(
        .DEPTH(PartDepth),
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
        .DEPTH(WaitDepth),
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
  end

  // ==========================================================================
  // Table match of each part
  // ==========================================================================
  typedef struct packed {
    entry_mask_t               used;
    logic                      any_miss;
    logic                      one_miss;
    tile_req_t                 miss;
    logic [NUM_CH-1:0][1:0]    hit;
    rtt_id_t [NUM_CH-1:0][1:0] idx;
  } match_t;

  function automatic match_t match_part(
      tile_req_t [NUM_CH-1:0][1:0] reqs, logic [RTT_ENTRIES-1:0] valid,
      logic [TILE_X_W-1:0] tx[RTT_ENTRIES], logic [TILE_Y_W-1:0] ty[RTT_ENTRIES]);
    match_t m;
    m.used     = '0;
    m.any_miss = 1'b0;
    m.miss     = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      for (int r = 1; r >= 0; r--) begin
        tile_req_t req;
        req         = reqs[c][r];
        m.hit[c][r] = 1'b0;
        m.idx[c][r] = '0;
        for (int e = 0; e < RTT_ENTRIES; e++) begin
          if (valid[e] && (tx[e] == req.tx) && (ty[e] == req.ty)) begin
            m.hit[c][r] = 1'b1;
            m.idx[c][r] = rtt_id_t'(e);
          end
        end
        if (req.need && m.hit[c][r]) begin
          m.used[m.idx[c][r]] = 1'b1;
        end
        if (req.need && !m.hit[c][r]) begin
          m.any_miss = 1'b1;
          m.miss     = req;
        end
      end
    end

    // A part missing one distinct tile completes as that tile is issued
    m.one_miss = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < 2; r++) begin
        tile_req_t req;
        req = reqs[c][r];
        if (req.need && !m.hit[c][r] && ((req.tx != m.miss.tx) || (req.ty != m.miss.ty))) begin
          m.one_miss = 1'b0;
        end
      end
    end
    return m;
  endfunction

  match_t      [CACHE_HALVES-1:0] head_match;
  match_t      [CACHE_HALVES-1:0] next_match;
  logic        [CACHE_HALVES-1:0] any_miss;
  logic        [CACHE_HALVES-1:0] issue_next;
  tile_req_t   [CACHE_HALVES-1:0] miss_req;
  seq_t        [CACHE_HALVES-1:0] miss_seq;
  entry_mask_t [CACHE_HALVES-1:0] used_now;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_match
    assign head_match[h] = match_part(part_head[h].reqs, rtt_valid[h], rtt_tx[h], rtt_ty[h]);
    assign next_match[h] = match_part(part_next[h].reqs, rtt_valid[h], rtt_tx[h], rtt_ty[h]);

    // Misses of the head go first, then those of the part behind it
    assign issue_next[h] = !(part_valid[h] && head_match[h].any_miss);
    assign any_miss[h] = (part_valid[h] && head_match[h].any_miss)
        || (next_valid[h] && next_match[h].any_miss);
    assign miss_req[h] = issue_next[h] ? next_match[h].miss : head_match[h].miss;
    assign miss_seq[h] = issue_next[h] ? part_next[h].seq : part_head[h].seq;
    assign used_now[h] = (part_valid[h] ? head_match[h].used : '0)
        | (next_valid[h] ? next_match[h].used : '0);
  end

  // ==========================================================================
  // Allocation and drain
  // ==========================================================================
  logic        [CACHE_HALVES-1:0] victim_found;
  rtt_id_t     [CACHE_HALVES-1:0] victim;
  logic        [CACHE_HALVES-1:0] allocate;
  logic        [CACHE_HALVES-1:0] drain;
  rtt_id_t     [CACHE_HALVES-1:0] drain_idx;
  entry_mask_t [CACHE_HALVES-1:0] push_mask;
  entry_mask_t [CACHE_HALVES-1:0] pop_mask;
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
      part_done[h] = part_valid[h] && !discard && !dir.stalled[h] && result_in_ready[h]
          && (!head_match[h].any_miss
              || (head_match[h].one_miss && allocate[h] && !issue_next[h]));
      push_mask[h] = '0;
      if (part_done[h]) begin
        push_mask[h] = head_match[h].used;
        if (head_match[h].any_miss) begin
          push_mask[h][victim[h]] = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < 2; r++) begin
          result_tail[h].need[c][r] = part_head[h].reqs[c][r].need;
          result_tail[h].idx[c][r]  = head_match[h].hit[c][r] ? head_match[h].idx[c][r] : victim[h];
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
          drain[h]     = dir.stalled[h] && !allocate[h] && !discard;
          drain_idx[h] = rtt_id_t'(e);
        end
      end
    end
  end

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_req
    assign dir.req_valid[h] = !discard && !dir.stalled[h] && any_miss[h] && victim_found[h];
    assign dir.req_tx[h]    = miss_req[h].tx;
    assign dir.req_ty[h]    = miss_req[h].ty;
    assign dir.req_id[h]    = victim[h];
    assign dir.req_seq[h]   = miss_seq[h];
    assign allocate[h]      = dir.req_valid[h] && dir.req_ready[h];

    always_comb begin
      dir.pin_valid[h] = 1'b0;
      dir.pin_addr[h]  = rtt_addr[h][victim[h]];
      dir.pin_seq[h]   = rtt_seq[h][victim[h]];
      if (allocate[h]) begin
        dir.pin_valid[h] = rtt_valid[h][victim[h]];
      end else if (drain[h]) begin
        dir.pin_valid[h] = 1'b1;
        dir.pin_addr[h]  = rtt_addr[h][drain_idx[h]];
        dir.pin_seq[h]   = rtt_seq[h][drain_idx[h]];
      end
    end
  end

  assign dir.epoch = {pass.data.rec.line, pass.data.rec.qx};

  // ==========================================================================
  // Table update
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_table
    for (genvar e = 0; e < RTT_ENTRIES; e++) begin : g_entry
      logic take;
      logic answer;
      logic leave;

      assign take   = allocate[h] && (victim[h] == rtt_id_t'(e));
      assign answer = dir.rsp_valid[h] && (dir.rsp_id[h] == rtt_id_t'(e));
      assign leave  = drain[h] && (drain_idx[h] == rtt_id_t'(e));

      always_ff @(posedge clk) begin
        if (!rst_n || discard) begin
          rtt_valid[h][e]   <= 1'b0;
          rtt_ready[h][e]   <= 1'b0;
          rtt_pending[h][e] <= 1'b0;
          rtt_recent[h][e]  <= 1'b0;
          rtt_refs[h][e]    <= '0;
        end else begin
          if (take) begin
            rtt_valid[h][e]   <= 1'b1;
            rtt_ready[h][e]   <= 1'b0;
            rtt_pending[h][e] <= 1'b0;
          end else if (leave) begin
            rtt_valid[h][e] <= 1'b0;
          end else if (answer) begin
            rtt_ready[h][e] <= 1'b1;
            rtt_pending[h][e] <= dir.rsp_pending[h] && ticket_in_flight(
                dir.rsp_ticket[h], completed, dir.issued
            );
          end else if (rtt_pending[h][e] && !ticket_in_flight(
                  rtt_ticket[h][e], completed, dir.issued
              )) begin
            rtt_pending[h][e] <= 1'b0;
          end

          if (take || push_mask[h][e] || pop_mask[h][e]) begin
            rtt_recent[h][e] <= 1'b1;
          end else if (&(rtt_recent[h] | ~rtt_valid[h])) begin
            rtt_recent[h][e] <= 1'b0;
          end

          rtt_refs[h][e] <= rtt_refs[h][e] + RefW'(push_mask[h][e]) - RefW'(pop_mask[h][e]);
        end
      end

      always_ff @(posedge clk) begin
        if (take) begin
          rtt_tx[h][e]  <= dir.req_tx[h];
          rtt_ty[h][e]  <= dir.req_ty[h];
          rtt_seq[h][e] <= miss_seq[h];
        end else if (pop_mask[h][e]) begin
          rtt_seq[h][e] <= wait_head.seq;
        end
        if (answer) begin
          rtt_addr[h][e]   <= dir.rsp_addr[h];
          rtt_ticket[h][e] <= dir.rsp_ticket[h];
        end
      end
    end
  end

  // ==========================================================================
  // Record gather
  // ==========================================================================
  logic                      head_ready;
  quad_rec_t                 gather_rec;
  logic      [QuadTiles-1:0] gather_pending;
  ticket_t   [QuadTiles-1:0] gather_ticket;
  ticket_t   [QuadTiles-1:0] gather_distance;
  logic                      build_valid;
  logic                      build_ready;

  always_comb begin
    head_ready = wait_valid && (&result_valid);
    gather_rec = wait_head.rec;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic column;
        column = (wait_head.rec.win[c].col_parity != 1'(h));
        for (int r = 0; r < 2; r++) begin
          rtt_id_t e;
          int unsigned k;
          e = result_head[h].idx[c][r];
          k = (h * NUM_CH + c) * 2 + r;
          gather_rec.win[c].addr[r][column] = rtt_addr[h][e];
          gather_pending[k] = 1'b0;
          gather_ticket[k] = rtt_ticket[h][e];
          gather_distance[k] = rtt_ticket[h][e] - completed;
          if (result_head[h].need[c][r]) begin
            if (!rtt_ready[h][e]) begin
              head_ready = 1'b0;
            end
            gather_pending[k] = rtt_pending[h][e] &&
                ticket_in_flight(rtt_ticket[h][e], completed, dir.issued);
          end
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      pop_mask[h] = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < 2; r++) begin
          if (gather_pop && result_head[h].need[c][r]) begin
            pop_mask[h][result_head[h].idx[c][r]] = 1'b1;
          end
        end
      end
    end
  end

  assign gather_pop = head_ready && !discard && build_ready;

  // ==========================================================================
  // Newest ticket
  // ==========================================================================
  quad_rec_t                 build_rec;
  logic      [QuadTiles-1:0] build_pending;
  ticket_t   [QuadTiles-1:0] build_ticket;
  ticket_t   [QuadTiles-1:0] build_distance;
  logic                      out_valid;

  assign build_ready = !build_valid || !out_valid || rec_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      build_valid <= 1'b0;
    end else if (build_ready) begin
      build_valid <= gather_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_pop) begin
      build_rec      <= gather_rec;
      build_pending  <= gather_pending;
      build_ticket   <= gather_ticket;
      build_distance <= gather_distance;
    end
  end

  localparam int unsigned TreeWidth = 16;

  quad_rec_t newest_rec;

  // Tickets in flight lie within half the ticket range of the completed
  // count, so the newest one has the largest distance from it.
  always_comb begin
    logic    [TreeWidth-1:0] tree_any;
    ticket_t [TreeWidth-1:0] tree_distance;
    ticket_t [TreeWidth-1:0] tree_ticket;
    for (int k = 0; k < TreeWidth; k++) begin
      if (k < QuadTiles) begin
        tree_any[k]      = build_pending[k];
        tree_distance[k] = build_distance[k];
        tree_ticket[k]   = build_ticket[k];
      end else begin
        tree_any[k]      = 1'b0;
        tree_distance[k] = '0;
        tree_ticket[k]   = '0;
      end
    end
    for (int width = TreeWidth / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        logic take_right;
        take_right = tree_any[2*k+1]
            && (!tree_any[2*k] || (tree_distance[2*k+1] > tree_distance[2*k]));
        tree_any[k] = tree_any[2*k] || tree_any[2*k+1];
        tree_distance[k] = take_right ? tree_distance[2*k+1] : tree_distance[2*k];
        tree_ticket[k] = take_right ? tree_ticket[2*k+1] : tree_ticket[2*k];
      end
    end
    newest_rec             = build_rec;
    newest_rec.wait_ticket = tree_any[0];
    newest_rec.ticket      = tree_ticket[0];
  end

  // ==========================================================================
  // Record output
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      out_valid <= 1'b0;
    end else if (!out_valid || rec_out.ready) begin
      out_valid <= build_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (build_valid && (!out_valid || rec_out.ready)) begin
      rec_out.data <= newest_rec;
    end
  end

  assign rec_out.valid = rst_n && out_valid && !discard;

  assign busy = window_busy || pass.valid || wait_valid || build_valid || out_valid
      || (|part_valid) || (|next_valid);

endmodule
