// ============================================================================
// pa_tile_dir.sv : tag directory, allocation and fill tickets
// ============================================================================

module pa_tile_dir
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned PREFETCH_CAP = 384
) (
    input  logic                 clk,
    input  logic                 rst_n,
           pa_frame_if.unit      frame,
           pa_dir_if.dir         dir,
           pa_pref_if.dir        pref,
           pa_retire_if.dir      retire,
           pa_fill_req_if.src    fill_req,
           pa_fill_done_if.cache fill_done,
           pa_unit_dbg_if.unit   dbg,
    output logic                 cnt_lookup,
    output logic                 cnt_miss,
    output logic                 cnt_prefetch_fill,
    output logic                 busy
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);
  localparam int unsigned PrefCountW = $clog2(CACHE_SLOTS + 1);
  localparam int unsigned BacklogW = 16;
  localparam int unsigned StampW = OUT_Y_W;

  typedef enum logic [1:0] {
    REQ_DEMAND   = 2'd0,
    REQ_PREFETCH = 2'd1,
    REQ_DEBUG    = 2'd2
  } req_kind_e;

  typedef struct packed {
    req_kind_e           kind;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    seq_t                seq;
    rtt_id_t             id;
    way_t                way;
  } dir_req_t;

  typedef logic [StampW-1:0] stamp_t;
  typedef logic [CACHE_WAYS-1:0] way_mask_t;

  // Directory entry readback fields
  typedef struct packed {
    logic [AXI_DATA_W-61-1:0] zero;
    logic                     prefetched;
    logic                     held;
    logic                     pin_valid;
    seq_t                     pin;
    ticket_t                  ticket;
    logic [TILE_Y_W-1:0]      ty;
    logic [TILE_X_W-1:0]      tx;
    slot_state_e              state;
  } dir_readback_t;

  logic discard;

  assign discard = frame.flush || frame.abort;

  // ==========================================================================
  // Debug request
  // ==========================================================================
  logic                             dbg_pending;
  logic          [      SLOT_W-1:0] dbg_slot;
  logic          [CACHE_HALVES-1:0] dbg_push;
  logic          [CACHE_HALVES-1:0] dbg_rsp;
  dir_readback_t [CACHE_HALVES-1:0] dbg_data;

  assign dbg.req_ready = rst_n && !dbg_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pending <= 1'b0;
    end else if (dbg.req_valid && dbg.req_ready) begin
      dbg_pending <= 1'b1;
    end else if (|dbg_push) begin
      dbg_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg.req_valid && dbg.req_ready) begin
      dbg_slot <= dbg.req_addr[SLOT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg.rsp_valid <= 1'b0;
    end else begin
      dbg.rsp_valid <= |dbg_rsp;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg_rsp[0]) begin
      dbg.rsp_data <= dbg_data[0];
    end else if (dbg_rsp[1]) begin
      dbg.rsp_data <= dbg_data[1];
    end
  end

  // ==========================================================================
  // Tickets
  // ==========================================================================
  ticket_t                    next_ticket;
  logic    [CACHE_HALVES-1:0] alloc;
  ticket_t [CACHE_HALVES-1:0] alloc_ticket;

  assign retire.issued   = next_ticket;
  assign dir.issued      = next_ticket;
  assign alloc_ticket[0] = next_ticket;
  assign alloc_ticket[1] = next_ticket + ticket_t'(alloc[0]);

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      next_ticket <= '0;
    end else begin
      next_ticket <= next_ticket + ticket_t'(alloc[0]) + ticket_t'(alloc[1]);
    end
  end

  // ==========================================================================
  // Prefetched-unreferenced count
  // ==========================================================================
  logic [  PrefCountW-1:0] pref_count;
  logic [CACHE_HALVES-1:0] pref_up;
  logic [CACHE_HALVES-1:0] pref_down;
  logic                    pref_room;

  assign pref_room = pref_count < PrefCountW'(PREFETCH_CAP);

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      pref_count <= '0;
    end else begin
      pref_count <= pref_count
          + PrefCountW'(pref_up[0]) + PrefCountW'(pref_up[1])
          - PrefCountW'(pref_down[0]) - PrefCountW'(pref_down[1]);
    end
  end

  // ==========================================================================
  // Halves
  // ==========================================================================
  logic      [CACHE_HALVES-1:0] fill_push;
  fill_req_t [CACHE_HALVES-1:0] fill_push_data;
  logic      [CACHE_HALVES-1:0] fill_room;
  logic      [CACHE_HALVES-1:0] queue_busy;
  logic      [CACHE_HALVES-1:0] ev_lookup;
  logic      [CACHE_HALVES-1:0] ev_miss;
  logic      [CACHE_HALVES-1:0] ev_pref_fill;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half

    // ========================================================================
    // Slot storage
    // ========================================================================
    // Kept in flops rather than RAM: a flush clears every slot in one clock,
    // and the write stage, a table write-back and a fill completion update
    // three different slots in the same clock.
    slot_state_e                 st_state     [CACHE_SETS] [CACHE_WAYS];
    tag_t                        st_tag       [CACHE_SETS] [CACHE_WAYS];
    ticket_t                     st_ticket    [CACHE_SETS] [CACHE_WAYS];
    seq_t                        st_pin       [CACHE_SETS] [CACHE_WAYS];
    logic                        st_pin_valid [CACHE_SETS] [CACHE_WAYS];
    logic                        st_held      [CACHE_SETS] [CACHE_WAYS];
    logic                        st_pref      [CACHE_SETS] [CACHE_WAYS];
    stamp_t                      st_stamp     [CACHE_SETS] [CACHE_WAYS];
    way_t                        st_newest    [CACHE_SETS];

    // ========================================================================
    // Request queue
    // ========================================================================
    // Requests stay queued until the write stage completes them, so a
    // replay rewinds the read pointer to the head and keeps their order.
    dir_req_t                    queue        [QueueDepth];
    logic        [QueuePtrW-1:0] queue_head;
    logic        [QueueCntW-1:0] queue_count;
    logic        [QueueCntW-1:0] queue_issued;
    logic                        queue_room;
    logic                        push;
    dir_req_t                    push_req;
    logic                        read_fire;
    logic                        w_done;
    logic                        w_replay;

    assign queue_room = !discard && (queue_count < QueueCntW'(QueueDepth));

    assign dir.req_ready[h] = rst_n && queue_room;
    assign dbg_push[h] = rst_n && queue_room && !dir.req_valid[h]
        && dbg_pending && (dbg_slot[SLOT_W-1] == HALF_W'(h));
    assign pref.tile_ready[h] = rst_n && queue_room && frame.run && pref_room
        && !dir.req_valid[h] && !dbg_push[h];

    always_comb begin
      push     = 1'b0;
      push_req = '0;
      if (dir.req_valid[h] && dir.req_ready[h]) begin
        push          = 1'b1;
        push_req.kind = REQ_DEMAND;
        push_req.tx   = dir.req_tx[h];
        push_req.ty   = dir.req_ty[h];
        push_req.seq  = dir.req_seq[h];
        push_req.id   = dir.req_id[h];
      end else if (dbg_push[h]) begin
        push          = 1'b1;
        push_req.kind = REQ_DEBUG;
        push_req.tx   = {{(TILE_X_W - SET_W - 1) {1'b0}}, dbg_slot[HALF_ADDR_W-1:WAY_W], 1'(h)};
        push_req.way  = dbg_slot[WAY_W-1:0];
      end else if (pref.tile_valid[h] && pref.tile_ready[h]) begin
        push          = 1'b1;
        push_req.kind = REQ_PREFETCH;
        push_req.tx   = pref.tile_tx[h];
        push_req.ty   = pref.tile_ty[h];
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        queue[QueuePtrW'(queue_head+queue_count)] <= push_req;
      end
    end

    assign read_fire = !discard && !w_replay && (queue_issued < queue_count);

    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        queue_head   <= '0;
        queue_count  <= '0;
        queue_issued <= '0;
      end else begin
        queue_head  <= queue_head + QueuePtrW'(w_done);
        queue_count <= queue_count + QueueCntW'(push) - QueueCntW'(w_done);
        if (w_replay) begin
          queue_issued <= '0;
        end else begin
          queue_issued <= queue_issued + QueueCntW'(read_fire) - QueueCntW'(w_done);
        end
      end
    end

    assign queue_busy[h] = queue_count != '0;

    // ========================================================================
    // Read stage
    // ========================================================================
    dir_req_t                     r_req;
    set_t                         r_set;
    logic                         w_valid;
    dir_req_t                     w_req;
    set_t                         w_set;
    tag_t                         w_tag;
    slot_state_e [CACHE_WAYS-1:0] w_state;
    tag_t        [CACHE_WAYS-1:0] w_way_tag;
    ticket_t     [CACHE_WAYS-1:0] w_ticket;
    seq_t        [CACHE_WAYS-1:0] w_pin;
    way_mask_t                    w_pin_valid;
    way_mask_t                    w_held;
    way_mask_t                    w_pref;
    way_mask_t                    w_pinned;
    way_mask_t                    w_recent;
    way_mask_t   [CACHE_WAYS-1:0] w_before;
    way_t                         w_newest;

    assign r_req = queue[QueuePtrW'(queue_head+queue_issued)];
    assign r_set = r_req.tx[HALF_W+:SET_W];

    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        w_valid <= 1'b0;
      end else begin
        w_valid <= read_fire;
      end
    end

    always_ff @(posedge clk) begin
      if (read_fire) begin
        w_req    <= r_req;
        w_set    <= r_set;
        w_tag    <= {r_req.tx[TILE_X_W-1-:TAG_X_W], r_req.ty};
        w_newest <= st_newest[r_set];
        for (int w = 0; w < CACHE_WAYS; w++) begin
          w_state[w]     <= st_state[r_set][w];
          w_way_tag[w]   <= st_tag[r_set][w];
          w_ticket[w]    <= st_ticket[r_set][w];
          w_pin[w]       <= st_pin[r_set][w];
          w_pin_valid[w] <= st_pin_valid[r_set][w];
          w_held[w]      <= st_held[r_set][w];
          w_pref[w]      <= st_pref[r_set][w];
          w_pinned[w]    <= st_pin_valid[r_set][w] && (st_pin[r_set][w] >= retire.retired);
          w_recent[w]    <= (st_stamp[r_set][w] + 1'b1) >= dir.epoch;
          for (int v = 0; v < CACHE_WAYS; v++) begin
            w_before[w][v] <= (st_stamp[r_set][w] < st_stamp[r_set][v])
                || ((st_stamp[r_set][w] == st_stamp[r_set][v]) && (w < v));
          end
        end
      end
    end

    // ========================================================================
    // Write stage
    // ========================================================================
    // The previous write-stage result is the only change the read stage
    // could not see.
    logic      last_valid;
    logic      last_alloc;
    set_t      last_set;
    tag_t      last_tag;
    way_t      last_way;
    ticket_t   last_ticket;
    logic      last_alloc_pref;

    logic      same_set;
    logic      merge;
    way_mask_t hit_vec;
    logic      hit;
    way_t      hit_way;
    logic      hit_pending;
    ticket_t   hit_ticket;
    way_mask_t eligible;
    way_mask_t victim_vec;
    logic      victim_found;
    way_t      victim;
    logic      is_demand;
    logic      is_prefetch;
    logic      is_debug;
    logic      do_hit;
    logic      do_alloc;
    logic      no_victim;
    logic      w_stall;

    assign is_demand   = w_req.kind == REQ_DEMAND;
    assign is_prefetch = w_req.kind == REQ_PREFETCH;
    assign is_debug    = w_req.kind == REQ_DEBUG;
    assign same_set    = last_valid && (last_set == w_set);
    assign merge       = same_set && last_alloc && (last_tag == w_tag);

    always_comb begin
      hit_vec = '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        hit_vec[w] = (w_state[w] != SLOT_INVALID) && (w_way_tag[w] == w_tag);
      end
      hit_way = '0;
      for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
        if (hit_vec[w]) begin
          hit_way = way_t'(w);
        end
      end
      hit         = merge || (hit_vec != '0);
      hit_way     = merge ? last_way : hit_way;
      hit_pending = merge || (w_state[hit_way] == SLOT_PENDING);
      hit_ticket  = merge ? last_ticket : w_ticket[hit_way];
    end

    // ========================================================================
    // Victim
    // ========================================================================
    // Least recently touched eligible way. When every eligible way was
    // touched in this line or the last, the set holds more live tiles than
    // ways, and the newest allocation is replaced to keep the older ones.
    always_comb begin
      way_mask_t invalid;
      way_mask_t lru;
      logic      crowded;
      invalid  = '0;
      eligible = '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        invalid[w]  = w_state[w] == SLOT_INVALID;
        eligible[w] = invalid[w] || ((w_state[w] != SLOT_PENDING) && !w_held[w] && !w_pinned[w]);
      end
      if (same_set && !last_alloc) begin
        eligible[last_way] = 1'b0;
      end

      lru     = '0;
      crowded = 1'b1;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        lru[w] = eligible[w];
        for (int v = 0; v < CACHE_WAYS; v++) begin
          if ((v != w) && eligible[v] && !w_before[w][v]) begin
            lru[w] = 1'b0;
          end
        end
        if (eligible[w] && !w_recent[w]) begin
          crowded = 1'b0;
        end
      end

      if ((eligible & invalid) != '0) begin
        victim_vec = eligible & invalid & ~((eligible & invalid) - 1'b1);
      end else if (crowded && eligible[w_newest]) begin
        victim_vec = way_mask_t'(1) << w_newest;
      end else begin
        victim_vec = lru;
      end

      victim_found = eligible != '0;
      victim       = '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (victim_vec[w]) begin
          victim = way_t'(w);
        end
      end
    end

    // ========================================================================
    // Decision
    // ========================================================================
    always_comb begin
      w_replay  = 1'b0;
      w_done    = 1'b0;
      do_hit    = 1'b0;
      do_alloc  = 1'b0;
      no_victim = 1'b0;
      if (w_valid && !discard) begin
        // The set was read before the previous allocation was written, so
        // any other request to that set replays, a hit included.
        if (is_debug) begin
          w_done = 1'b1;
        end else if (merge) begin
          w_done = 1'b1;
          do_hit = 1'b1;
        end else if (same_set && last_alloc) begin
          w_replay = 1'b1;
        end else if (hit) begin
          w_done = 1'b1;
          do_hit = 1'b1;
        end else if (is_prefetch && (!victim_found || !fill_room[h] || !pref_room)) begin
          w_done = 1'b1;
        end else if (!victim_found || !fill_room[h]) begin
          w_replay  = 1'b1;
          no_victim = 1'b1;
        end else begin
          w_done   = 1'b1;
          do_alloc = 1'b1;
        end
      end
    end

    assign alloc[h] = do_alloc;
    assign fill_push[h] = do_alloc;
    assign fill_push_data[h] = '{
            tx: w_req.tx,
            ty: w_req.ty,
            slot: {1'(h), w_set, victim},
            ticket: alloc_ticket[h]
        };

    assign pref_up[h] = do_alloc && is_prefetch;
    assign pref_down[h] = (do_alloc && (w_state[victim] != SLOT_INVALID) && w_pref[victim])
        || (do_hit && is_demand && !merge && w_pref[hit_way])
        || (do_hit && is_demand && merge && last_alloc_pref);

    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        last_valid <= 1'b0;
        last_alloc <= 1'b0;
      end else begin
        last_valid <= do_hit || do_alloc;
        last_alloc <= do_alloc;
      end
    end

    always_ff @(posedge clk) begin
      if (do_hit || do_alloc) begin
        last_set        <= w_set;
        last_tag        <= w_tag;
        last_way        <= do_alloc ? victim : hit_way;
        last_ticket     <= alloc_ticket[h];
        last_alloc_pref <= is_prefetch;
      end
    end

    assign ev_lookup[h]    = is_demand && (do_hit || do_alloc);
    assign ev_miss[h]      = is_demand && do_alloc;
    assign ev_pref_fill[h] = is_prefetch && do_alloc;

    // ========================================================================
    // Lookup response
    // ========================================================================
    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        dir.rsp_valid[h] <= 1'b0;
        w_stall          <= 1'b0;
      end else begin
        dir.rsp_valid[h] <= is_demand && (do_hit || do_alloc);
        if (is_demand && w_valid && !w_replay) begin
          w_stall <= 1'b0;
        end else if (no_victim && is_demand) begin
          w_stall <= 1'b1;
        end
      end
    end

    assign dir.stalled[h] = w_stall;

    always_ff @(posedge clk) begin
      if (is_demand && (do_hit || do_alloc)) begin
        dir.rsp_id[h]      <= w_req.id;
        dir.rsp_addr[h]    <= {w_set, do_alloc ? victim : hit_way};
        dir.rsp_ticket[h]  <= do_alloc ? alloc_ticket[h] : hit_ticket;
        dir.rsp_pending[h] <= do_alloc || hit_pending;
      end
    end

    // ========================================================================
    // Debug readback
    // ========================================================================
    assign dbg_rsp[h] = w_valid && !discard && is_debug;

    always_comb begin
      way_t w;
      w                      = w_req.way;
      dbg_data[h]            = '0;
      dbg_data[h].state      = w_state[w];
      dbg_data[h].tx         = {w_way_tag[w][TAG_W-1-:TAG_X_W], w_set, 1'(h)};
      dbg_data[h].ty         = w_way_tag[w][TILE_Y_W-1:0];
      dbg_data[h].ticket     = w_ticket[w];
      dbg_data[h].pin        = w_pin[w];
      dbg_data[h].pin_valid  = w_pin_valid[w];
      dbg_data[h].held       = w_held[w];
      dbg_data[h].prefetched = w_pref[w];
    end

    // ========================================================================
    // Slot update
    // ========================================================================
    logic done_here;
    logic pin_here;
    set_t pin_set;
    way_t pin_way;
    set_t done_set;
    way_t done_way;

    assign done_here = fill_done.done_valid && (fill_done.done_slot[SLOT_W-1] == HALF_W'(h));
    assign done_set  = fill_done.done_slot[HALF_ADDR_W-1:WAY_W];
    assign done_way  = fill_done.done_slot[WAY_W-1:0];
    assign pin_here  = dir.pin_valid[h] && !discard;
    assign pin_set   = dir.pin_addr[h][HALF_ADDR_W-1:WAY_W];
    assign pin_way   = dir.pin_addr[h][WAY_W-1:0];

    // Later writes in each block take priority: an allocation over a hit,
    // a hit over a table write-back, and an allocation over a completion.
    // A completion and an allocation never meet on one slot.
    always_ff @(posedge clk) begin
      if (!rst_n || frame.flush) begin
        for (int s = 0; s < CACHE_SETS; s++) begin
          st_newest[s] <= '0;
          for (int w = 0; w < CACHE_WAYS; w++) begin
            st_state[s][w]     <= SLOT_INVALID;
            st_pin_valid[s][w] <= 1'b0;
            st_held[s][w]      <= 1'b0;
            st_pref[s][w]      <= 1'b0;
          end
        end
      end else begin
        if (done_here) begin
          st_state[done_set][done_way] <= fill_done.done_err ? SLOT_ERROR : SLOT_VALID;
        end

        if (pin_here) begin
          st_pin_valid[pin_set][pin_way] <= 1'b1;
          st_held[pin_set][pin_way]      <= 1'b0;
        end

        if (do_hit && is_demand) begin
          st_pin_valid[w_set][hit_way] <= 1'b1;
          st_held[w_set][hit_way]      <= 1'b1;
          st_pref[w_set][hit_way]      <= 1'b0;
        end

        if (do_alloc) begin
          st_newest[w_set]            <= victim;
          st_state[w_set][victim]     <= SLOT_PENDING;
          st_pin_valid[w_set][victim] <= is_demand;
          st_held[w_set][victim]      <= is_demand;
          st_pref[w_set][victim]      <= is_prefetch;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pin_here) begin
        st_pin[pin_set][pin_way]   <= dir.pin_seq[h];
        st_stamp[pin_set][pin_way] <= dir.epoch;
      end

      if (do_hit) begin
        st_stamp[w_set][hit_way] <= dir.epoch;
        if (is_demand) begin
          st_pin[w_set][hit_way] <= w_req.seq;
        end
      end

      if (do_alloc) begin
        st_tag[w_set][victim]    <= w_tag;
        st_ticket[w_set][victim] <= alloc_ticket[h];
        st_stamp[w_set][victim]  <= dir.epoch;
        if (is_demand) begin
          st_pin[w_set][victim] <= w_req.seq;
        end
      end
    end
  end

  // ==========================================================================
  // Fill requests
  // ==========================================================================
  // Each half queues its own requests, and the two are merged back into
  // strictly consecutive ticket order.
  ticket_t                      send_ticket;
  logic      [CACHE_HALVES-1:0] fill_out_valid;
  fill_req_t [CACHE_HALVES-1:0] fill_out_data;
  logic      [CACHE_HALVES-1:0] fill_pop;
  logic      [CACHE_HALVES-1:0] fill_next;
  logic      [  FillCountW-1:0] unused_fill_count[CACHE_HALVES];

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_fill
    pa_fifo #(
        .DEPTH(FillDepth),
        .WIDTH($bits(fill_req_t))
    ) u_fill (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (discard),
        .in_valid (fill_push[h]),
        .in_ready (fill_room[h]),
        .in_data  (fill_push_data[h]),
        .out_valid(fill_out_valid[h]),
        .out_ready(fill_pop[h]),
        .out_data (fill_out_data[h]),
        .count    (unused_fill_count[h])
    );

    assign fill_next[h] = fill_out_valid[h] && (fill_out_data[h].ticket == send_ticket);
    assign fill_pop[h]  = fill_next[h] && fill_req.ready && !discard;
  end

  assign fill_req.valid = rst_n && (|fill_next) && !discard;
  assign fill_req.data  = fill_next[0] ? fill_out_data[0] : fill_out_data[1];

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      send_ticket <= '0;
    end else if (fill_req.valid && fill_req.ready) begin
      send_ticket <= send_ticket + 1'b1;
    end
  end

  // ==========================================================================
  // Counter pulses
  // ==========================================================================
  // Two halves can count in one clock, so each event class keeps a backlog
  // and pulses once per clock until it is drained.
  logic [BacklogW-1:0] backlog_lookup;
  logic [BacklogW-1:0] backlog_miss;
  logic [BacklogW-1:0] backlog_pref;

  function automatic logic [BacklogW:0] drain_backlog(logic [BacklogW-1:0] backlog,
                                                      logic [CACHE_HALVES-1:0] events);
    logic [BacklogW-1:0] total;
    logic                pulse;
    total = backlog + BacklogW'(events[0]) + BacklogW'(events[1]);
    pulse = total != '0;
    return {pulse, total - BacklogW'(pulse)};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_lookup    <= '0;
      backlog_miss      <= '0;
      backlog_pref      <= '0;
      cnt_lookup        <= 1'b0;
      cnt_miss          <= 1'b0;
      cnt_prefetch_fill <= 1'b0;
    end else begin
      {cnt_lookup, backlog_lookup}      <= drain_backlog(backlog_lookup, ev_lookup);
      {cnt_miss, backlog_miss}          <= drain_backlog(backlog_miss, ev_miss);
      {cnt_prefetch_fill, backlog_pref} <= drain_backlog(backlog_pref, ev_pref_fill);
    end
  end

  assign busy = (|queue_busy) || (|fill_out_valid);

endmodule
