// ============================================================================
// pa_tile_dir.sv : tag directory, allocation and fill tickets
// ============================================================================

module pa_tile_dir
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           pa_frame_if.unit                      frame,
           pa_dir_if.dir                         dir,
           pa_pref_if.dir                        pref,
           pa_retire_if.dir                      retire,
           pa_fill_req_if.src                    fill_req,
           pa_fill_done_if.cache                 fill_done,
           pa_unit_dbg_if.unit                   dbg,
    output logic                 [CNT_INC_W-1:0] cnt_lookup,
    output logic                 [CNT_INC_W-1:0] cnt_miss,
    output logic                 [CNT_INC_W-1:0] cnt_prefetch_fill,
    output logic                 [CNT_INC_W-1:0] cnt_pf_late,
    input  logic                 [PF_LEAD_W-1:0] pf_lead,
    output logic                                 busy
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);
  localparam int unsigned PrefCountW = $clog2(CACHE_SLOTS + 1);

  typedef enum logic [1:0] {
    REQ_DEMAND   = 2'd0,
    REQ_PREFETCH = 2'd1,
    REQ_DEBUG    = 2'd2
  } req_kind_e;

  typedef struct packed {
    req_kind_e           kind;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    set_t                set;
    seq_t                seq;
    rtt_id_t             id;
    way_t                way;
  } dir_req_t;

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
  // A read stays open until its response. A queued read that an abort or
  // flush discards is read again, and while the halves discard their
  // queues a read bypasses them, so a read never waits for the next frame.
  logic                             dbg_pending;
  logic                             dbg_queued;
  logic          [      SLOT_W-1:0] dbg_slot;
  logic          [CACHE_HALVES-1:0] dbg_push;
  logic          [CACHE_HALVES-1:0] dbg_direct;
  logic          [CACHE_HALVES-1:0] dbg_direct_read;
  logic          [CACHE_HALVES-1:0] dbg_direct_write;
  logic          [CACHE_HALVES-1:0] dbg_rsp;
  dir_readback_t [CACHE_HALVES-1:0] dbg_data;

  assign dbg.req_ready = rst_n && !dbg_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pending      <= 1'b0;
      dbg_queued       <= 1'b0;
      dbg_direct_read  <= '0;
      dbg_direct_write <= '0;
    end else begin
      if (dbg.req_valid && dbg.req_ready) begin
        dbg_pending <= 1'b1;
      end else if (|dbg_rsp) begin
        dbg_pending <= 1'b0;
      end
      if ((|dbg_rsp) || discard) begin
        dbg_queued <= 1'b0;
      end else if (|dbg_push) begin
        dbg_queued <= 1'b1;
      end
      dbg_direct_read  <= dbg_direct;
      dbg_direct_write <= dbg_direct_read;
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
  // The next two tickets are kept ready, so an allocation only selects one.
  ticket_t                    next_ticket;
  ticket_t                    next_plus_one;
  ticket_t                    next_plus_two;
  logic    [CACHE_HALVES-1:0] alloc;
  ticket_t [CACHE_HALVES-1:0] alloc_ticket;

  assign retire.issued   = next_ticket;
  assign dir.issued      = next_ticket;
  assign alloc_ticket[0] = next_ticket;
  assign alloc_ticket[1] = alloc[0] ? next_plus_one : next_ticket;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      next_ticket   <= '0;
      next_plus_one <= ticket_t'(1);
      next_plus_two <= ticket_t'(2);
    end else if (alloc[0] && alloc[1]) begin
      next_ticket   <= next_plus_two;
      next_plus_one <= next_plus_two + ticket_t'(1);
      next_plus_two <= next_plus_two + ticket_t'(2);
    end else if (alloc[0] || alloc[1]) begin
      next_ticket   <= next_plus_one;
      next_plus_one <= next_plus_two;
      next_plus_two <= next_plus_two + ticket_t'(1);
    end
  end

  // ==========================================================================
  // Prefetched-unreferenced count
  // ==========================================================================
  logic [  PrefCountW-1:0] pref_count;
  logic [CACHE_HALVES-1:0] pref_up;
  logic [CACHE_HALVES-1:0] pref_down;
  logic                    pref_room;

  // Until the first demand lookup of a frame no slot is live, so the
  // prefetch of the first lines may take more slots.
  logic                    demand_seen;
  logic [  PrefCountW-1:0] pref_cap;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      demand_seen <= 1'b0;
    end else if ((dir.req_valid & dir.req_ready) != '0) begin
      demand_seen <= 1'b1;
    end
  end

  assign pref_cap  = demand_seen ? PrefCountW'(PF_CAP) : PrefCountW'(PF_CAP_START);
  assign pref_room = pref_count < pref_cap;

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
  // Touch positions
  // ==========================================================================
  // Touches are raster positions, so a tile that demand passed in this line
  // without using it is older than one it used at a later column of the line
  // before. Demand is about PREFETCH.LEAD lines behind the prefetch walk, so
  // a prefetch touches its slot that many lines later. Its tile then does not
  // age before demand reaches it, and it ages normally if demand never does.
  // Until the first demand lookup of a frame the lookup still shows the last
  // quad of the frame before, so position 0 is taken instead.
  stamp_t                epoch;
  logic   [ OUT_Y_W-1:0] epoch_line;
  logic   [OUT_QX_W-1:0] epoch_qx;
  logic   [   OUT_Y_W:0] pf_line;
  stamp_t                pf_stamp;
  stamp_t                recent_floor;

  assign epoch      = demand_seen ? dir.epoch : '0;
  assign epoch_line = epoch[STAMP_W-1-:OUT_Y_W];
  assign epoch_qx   = epoch[OUT_QX_W-1:0];
  assign pf_line    = (OUT_Y_W + 1)'(epoch_line) + (OUT_Y_W + 1)'(pf_lead);

  always_ff @(posedge clk) begin
    pf_stamp     <= {pf_line[OUT_Y_W] ? {OUT_Y_W{1'b1}} : pf_line[OUT_Y_W-1:0], epoch_qx};
    recent_floor <= (epoch_line == '0) ? '0 : {epoch_line - 1'b1, epoch_qx};
  end

  // ==========================================================================
  // Halves
  // ==========================================================================
  logic      [CACHE_HALVES-1:0] fill_push;
  fill_req_t [CACHE_HALVES-1:0] fill_push_data;
  logic      [CACHE_HALVES-1:0] fill_room;
  logic      [  FillCountW-1:0] fill_count     [CACHE_HALVES];
  logic      [CACHE_HALVES-1:0] queue_busy;
  logic      [CACHE_HALVES-1:0] ev_lookup;
  logic      [CACHE_HALVES-1:0] ev_miss;
  logic      [CACHE_HALVES-1:0] ev_pref_fill;
  logic      [CACHE_HALVES-1:0] ev_pf_late;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half

    // ========================================================================
    // Slot storage
    // ========================================================================
    // Kept in flops rather than RAM: a flush clears every slot in one clock,
    // and the write stage, a table write-back and a fill completion update
    // three different slots in the same clock. The wide fields are packed
    // arrays, so that synthesis never infers them as memories.
    slot_state_e                                  st_state     [CACHE_SETS] [CACHE_WAYS];
    logic                                         st_pin_valid [CACHE_SETS] [CACHE_WAYS];
    logic                                         st_held      [CACHE_SETS] [CACHE_WAYS];
    logic                                         st_pref      [CACHE_SETS] [CACHE_WAYS];
    way_t                                         st_newest    [CACHE_SETS];
    tag_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_tag;
    ticket_t     [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_ticket;
    seq_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_pin;
    stamp_t      [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_stamp;
    way_mask_t   [CACHE_SETS-1:0]                 st_pf_fill;

    // ========================================================================
    // Request queue
    // ========================================================================
    // Requests stay queued until the write stage completes them, so a
    // replay rewinds the read pointer to the head and keeps their order.
    dir_req_t                                     queue        [QueueDepth];
    logic        [ QueuePtrW-1:0]                 queue_head;
    logic        [ QueueCntW-1:0]                 queue_count;
    logic        [ QueueCntW-1:0]                 queue_issued;
    logic                                         queue_room;
    logic                                         queue_ahead;
    logic                                         push;
    dir_req_t                                     push_req;
    logic                                         select_fire;
    logic                                         r_hold;
    logic                                         w_done;
    logic                                         w_replay;

    assign queue_room = !discard && (queue_count < QueueCntW'(QueueDepth));

    dir_req_t dbg_req;

    always_comb begin
      dbg_req      = '0;
      dbg_req.kind = REQ_DEBUG;
      dbg_req.set  = dbg_slot[HALF_ADDR_W-1:WAY_W];
      dbg_req.way  = dbg_slot[WAY_W-1:0];
    end

    assign dir.req_ready[h] = rst_n && queue_room;
    assign dbg_push[h] = rst_n && queue_room && !dir.req_valid[h]
        && dbg_pending && !dbg_queued && (dbg_slot[SLOT_W-1] == HALF_W'(h));
    assign dbg_direct[h] = rst_n && discard && dbg_pending && !dbg_queued
        && !dbg_direct_read[h] && !dbg_direct_write[h] && (dbg_slot[SLOT_W-1] == HALF_W'(h));
    // A prefetch is taken only while the fill queue has room for it and for
    // every request ahead of it, so it never reaches the write stage without
    // room and is never dropped for that reason.
    assign pref.tile_ready[h] = rst_n && queue_room && frame.run && pref_room
        && ((QueueCntW + 1)'(fill_count[h]) + (QueueCntW + 1)'(queue_count)
            < (QueueCntW + 1)'(FillDepth))
        && !dir.req_valid[h] && !dbg_push[h];

    always_comb begin
      push     = 1'b0;
      push_req = '0;
      if (dir.req_valid[h] && dir.req_ready[h]) begin
        push          = 1'b1;
        push_req.kind = REQ_DEMAND;
        push_req.tx   = dir.req_tx[h];
        push_req.ty   = dir.req_ty[h];
        push_req.set  = tile_set(dir.req_tx[h][HALF_W+:SET_W], dir.req_ty[h][SET_W-1:0]);
        push_req.seq  = dir.req_seq[h];
        push_req.id   = dir.req_id[h];
      end else if (dbg_push[h]) begin
        push     = 1'b1;
        push_req = dbg_req;
      end else if (pref.tile_valid[h] && pref.tile_ready[h]) begin
        push          = 1'b1;
        push_req.kind = REQ_PREFETCH;
        push_req.tx   = pref.tile_tx[h];
        push_req.ty   = pref.tile_ty[h];
        push_req.set  = tile_set(pref.tile_tx[h][HALF_W+:SET_W], pref.tile_ty[h][SET_W-1:0]);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        queue[QueuePtrW'(queue_head+queue_count)] <= push_req;
      end
    end

    assign queue_ahead = queue_issued < queue_count;
    assign select_fire = !discard && !w_replay && !r_hold && queue_ahead;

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
          queue_issued <= queue_issued + QueueCntW'(select_fire) - QueueCntW'(w_done);
        end
      end
    end

    assign queue_busy[h] = queue_count != '0;

    // ========================================================================
    // Select stage
    // ========================================================================
    // The set of the next request is selected from the slot arrays and
    // registered, together with the updates written in the same clock, so
    // that the copy always equals the arrays. The 64-to-1 select and the
    // victim choice then sit in separate clocks.
    dir_req_t                   s_req;
    set_t                       s_set;
    logic                       s_load;
    dir_slot_t [CACHE_WAYS-1:0] s_way;
    way_t                       s_newest;

    assign s_req  = dbg_direct[h] ? dbg_req : queue[QueuePtrW'(queue_head+queue_issued)];
    assign s_set  = s_req.set;
    assign s_load = select_fire || dbg_direct[h];

    always_comb begin
      s_newest = st_newest[s_set];
      for (int w = 0; w < CACHE_WAYS; w++) begin
        s_way[w] = '{
            state: st_state[s_set][w],
            tag: st_tag[s_set][w],
            ticket: st_ticket[s_set][w],
            pin: st_pin[s_set][w],
            stamp: st_stamp[s_set][w],
            pin_valid: st_pin_valid[s_set][w],
            held: st_held[s_set][w],
            pref: st_pref[s_set][w],
            pf_fill: st_pf_fill[s_set][w]
        };
      end
    end

    // Forwarding of this clock's writes
    logic                       do_hit;
    logic                       do_alloc;
    way_t                       hit_way;
    way_t                       victim;
    set_t                       w_set;
    tag_t                       w_tag;
    dir_req_t                   w_req;
    logic                       is_demand;
    logic                       is_prefetch;
    stamp_t                     touch_stamp;
    logic                       done_here;
    logic                       pin_here;
    set_t                       pin_set;
    way_t                       pin_way;
    set_t                       done_set;
    way_t                       done_way;

    set_t                       r_set;
    tag_t                       r_tag;
    dir_slot_t [CACHE_WAYS-1:0] r_way;
    way_t                       r_newest;
    set_t                       copy_set;
    dir_slot_t [CACHE_WAYS-1:0] copy_base;
    dir_slot_t [CACHE_WAYS-1:0] copy_next;
    way_t                       copy_newest;

    assign copy_set = s_load ? s_set : r_set;

    always_comb begin
      copy_base   = s_load ? s_way : r_way;
      copy_newest = s_load ? s_newest : r_newest;
      if (do_alloc && (w_set == copy_set)) begin
        copy_newest = victim;
      end
      for (int w = 0; w < CACHE_WAYS; w++) begin
        copy_next[w] = copy_base[w];
        if (done_here && (done_set == copy_set) && (done_way == way_t'(w))) begin
          copy_next[w].state = fill_done.done_err ? SLOT_ERROR : SLOT_VALID;
        end
        if (pin_here && (pin_set == copy_set) && (pin_way == way_t'(w))) begin
          copy_next[w].pin_valid = 1'b1;
          copy_next[w].held      = 1'b0;
          copy_next[w].pin       = dir.pin_seq[h];
          copy_next[w].stamp     = epoch;
        end
        if (do_hit && (w_set == copy_set) && (hit_way == way_t'(w))) begin
          copy_next[w].stamp = touch_stamp;
          if (is_demand) begin
            copy_next[w].pin_valid = 1'b1;
            copy_next[w].held      = 1'b1;
            copy_next[w].pref      = 1'b0;
            copy_next[w].pin       = w_req.seq;
          end
        end
        if (do_alloc && (w_set == copy_set) && (victim == way_t'(w))) begin
          copy_next[w].state     = SLOT_PENDING;
          copy_next[w].tag       = w_tag;
          copy_next[w].ticket    = alloc_ticket[h];
          copy_next[w].pin_valid = is_demand;
          copy_next[w].held      = is_demand;
          copy_next[w].pref      = is_prefetch;
          copy_next[w].pf_fill   = is_prefetch;
          copy_next[w].stamp     = touch_stamp;
          if (is_demand) begin
            copy_next[w].pin = w_req.seq;
          end
        end
      end
    end

    // ========================================================================
    // Select-to-read registers
    // ========================================================================
    // A request of the set that the write stage allocates in, for another
    // tile, stays in the read stage for one more clock, in which its copy
    // takes the allocation. It then leaves with an exact set, where it would
    // otherwise have to replay.
    logic     r_valid;
    dir_req_t r_req;

    assign r_hold = r_valid && do_alloc && (w_set == r_set) && (w_tag != r_tag);

    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        r_valid <= 1'b0;
      end else begin
        r_valid <= select_fire || r_hold;
      end
    end

    always_ff @(posedge clk) begin
      if (s_load) begin
        r_req <= s_req;
      end
    end

    // The copy is cleared with the arrays at a flush
    always_ff @(posedge clk) begin
      r_set    <= copy_set;
      r_way    <= copy_next;
      r_newest <= copy_newest;
      if (!rst_n || frame.flush) begin
        r_newest <= '0;
        for (int w = 0; w < CACHE_WAYS; w++) begin
          r_way[w].state     <= SLOT_INVALID;
          r_way[w].pin_valid <= 1'b0;
          r_way[w].held      <= 1'b0;
          r_way[w].pref      <= 1'b0;
        end
      end
    end

    // ========================================================================
    // Read stage
    // ========================================================================
    // The read stage resolves the tag match and the victim from the copy,
    // so the write stage only chooses the outcome.
    slot_state_e [CACHE_WAYS-1:0] r_state;
    tag_t        [CACHE_WAYS-1:0] r_way_tag;
    ticket_t     [CACHE_WAYS-1:0] r_ticket;
    seq_t        [CACHE_WAYS-1:0] r_pin;
    stamp_t      [CACHE_WAYS-1:0] r_stamp;
    way_mask_t                    r_pin_valid;
    way_mask_t                    r_held;
    way_mask_t                    r_pref;
    way_mask_t                    r_pf_fill;
    assign r_tag = {r_req.tx[TILE_X_W-1-:TAG_X_W], r_req.ty};

    always_comb begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        r_state[w]     = r_way[w].state;
        r_way_tag[w]   = r_way[w].tag;
        r_ticket[w]    = r_way[w].ticket;
        r_pin[w]       = r_way[w].pin;
        r_stamp[w]     = r_way[w].stamp;
        r_pin_valid[w] = r_way[w].pin_valid;
        r_held[w]      = r_way[w].held;
        r_pref[w]      = r_way[w].pref;
        r_pf_fill[w]   = r_way[w].pf_fill;
      end
    end

    // Tag match
    way_mask_t r_hit_vec;
    way_t      r_hit_way;

    always_comb begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        r_hit_vec[w] = (r_state[w] != SLOT_INVALID) && (r_way_tag[w] == r_tag);
      end
      r_hit_way = '0;
      for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
        if (r_hit_vec[w]) begin
          r_hit_way = way_t'(w);
        end
      end
    end

    // ========================================================================
    // Victim
    // ========================================================================
    // Least recently touched eligible way. When every eligible way was
    // touched in this line or the last, the set holds more live tiles than
    // ways, and the newest allocation is replaced to keep the older ones,
    // unless it is a prefetched tile that demand has not reached yet.
    // The way that the write stage hits in this clock is excluded, because
    // its pin and HELD are written only at the end of the clock.
    way_mask_t r_invalid;
    way_mask_t r_recent;
    way_mask_t r_eligible;
    way_mask_t r_victim_vec;
    way_t      r_victim;

    always_comb begin
      way_mask_t lru;
      logic      crowded;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        r_invalid[w] = r_state[w] == SLOT_INVALID;
        r_recent[w] = r_stamp[w] >= recent_floor;
        r_eligible[w] = r_invalid[w] || ((r_state[w] != SLOT_PENDING) && !r_held[w]
            && !(r_pin_valid[w] && (r_pin[w] >= retire.retired)));
      end
      if (do_hit && (w_set == r_set)) begin
        r_eligible[hit_way] = 1'b0;
      end

      lru     = '0;
      crowded = 1'b1;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        lru[w] = r_eligible[w];
        for (int v = 0; v < CACHE_WAYS; v++) begin
          if ((v != w) && r_eligible[v] && ((r_stamp[v] < r_stamp[w])
              || ((r_stamp[v] == r_stamp[w]) && (v < w)))) begin
            lru[w] = 1'b0;
          end
        end
        if (r_eligible[w] && !r_recent[w]) begin
          crowded = 1'b0;
        end
      end

      if ((r_eligible & r_invalid) != '0) begin
        r_victim_vec = r_eligible & r_invalid & ~((r_eligible & r_invalid) - 1'b1);
      end else if (crowded && r_eligible[r_newest] && !r_pref[r_newest]) begin
        r_victim_vec = way_mask_t'(1) << r_newest;
      end else begin
        r_victim_vec = lru;
      end

      r_victim = '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (r_victim_vec[w]) begin
          r_victim = way_t'(w);
        end
      end
    end

    // ========================================================================
    // Read-to-write registers
    // ========================================================================
    // A request read under a replay or a hold is dropped with its valid bit.
    logic          w_valid;
    logic          w_hit;
    way_t          w_hit_way;
    logic          w_hit_pending;
    ticket_t       w_hit_ticket;
    logic          w_hit_pref;
    logic          w_hit_pf_fill;
    logic          victim_found;
    logic          w_victim_pref;
    logic          w_victim_live;
    dir_readback_t w_dbg_data;

    assign w_set = w_req.set;

    // verilator lint_off UNUSEDSIGNAL
    // The way of a debug read is used in the read stage only.
    logic unused_way;
    assign unused_way = ^w_req.way;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        w_valid <= 1'b0;
      end else begin
        w_valid <= r_valid && !w_replay && !r_hold;
      end
    end

    always_ff @(posedge clk) begin
      if (r_valid && !r_hold) begin
        w_req         <= r_req;
        w_tag         <= r_tag;
        w_hit         <= r_hit_vec != '0;
        w_hit_way     <= r_hit_way;
        w_hit_pending <= r_state[r_hit_way] == SLOT_PENDING;
        w_hit_ticket  <= r_ticket[r_hit_way];
        w_hit_pref    <= r_pref[r_hit_way];
        w_hit_pf_fill <= r_pf_fill[r_hit_way];
        victim_found  <= r_eligible != '0;
        victim        <= r_victim;
        w_victim_pref <= !r_invalid[r_victim] && r_pref[r_victim];
        w_victim_live <= !r_invalid[r_victim] && r_recent[r_victim];
      end
    end

    // Directory entry of a debug read
    way_t dbg_way;

    assign dbg_way = r_req.way;

    always_ff @(posedge clk) begin
      if ((r_valid || dbg_direct_read[h]) && (r_req.kind == REQ_DEBUG)) begin
        w_dbg_data <= '{
            zero: '0,
            prefetched: r_pref[dbg_way],
            held: r_held[dbg_way],
            pin_valid: r_pin_valid[dbg_way],
            pin: r_pin[dbg_way],
            ticket: r_ticket[dbg_way],
            ty: r_way_tag[dbg_way][TILE_Y_W-1:0],
            tx: {
              r_way_tag[dbg_way][TAG_W-1-:TAG_X_W],
              set_column(r_set, r_way_tag[dbg_way][SET_W-1:0]),
              1'(h)
            },
            state: r_state[dbg_way]
        };
      end
    end

    // ========================================================================
    // Write stage
    // ========================================================================
    // The previous write-stage result is the only change the read stage
    // could not see.
    logic    last_valid;
    logic    last_alloc;
    set_t    last_set;
    tag_t    last_tag;
    way_t    last_way;
    ticket_t last_ticket;
    logic    last_alloc_pref;

    logic    same_set;
    logic    merge;
    logic    hit;
    logic    hit_pending;
    ticket_t hit_ticket;
    logic    is_debug;
    logic    no_victim;
    logic    w_stall;

    assign is_demand   = w_req.kind == REQ_DEMAND;
    assign touch_stamp = is_prefetch ? pf_stamp : epoch;
    assign is_prefetch = w_req.kind == REQ_PREFETCH;
    assign is_debug    = w_req.kind == REQ_DEBUG;
    assign same_set    = last_valid && (last_set == w_set);
    assign merge       = same_set && last_alloc && (last_tag == w_tag);
    assign hit         = merge || w_hit;
    assign hit_way     = merge ? last_way : w_hit_way;
    assign hit_pending = merge || w_hit_pending;
    assign hit_ticket  = merge ? last_ticket : w_hit_ticket;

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
        // After an allocation only a request for the same tile can follow
        // in its set, because any other one was held in the read stage.
        if (is_debug) begin
          w_done = 1'b1;
        end else if (merge) begin
          w_done = 1'b1;
          do_hit = 1'b1;
        end else if (hit) begin
          w_done = 1'b1;
          do_hit = 1'b1;
        end else if (is_prefetch && (!victim_found || !fill_room[h] || !pref_room
                     || w_victim_live)) begin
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
    assign pref_down[h] = (do_alloc && w_victim_pref)
        || (do_hit && is_demand && !merge && w_hit_pref)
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

    // ========================================================================
    // Dropped prefetch report
    // ========================================================================
    always_ff @(posedge clk) begin
      if (!rst_n || discard) begin
        pref.tile_drop[h] <= 1'b0;
      end else begin
        pref.tile_drop[h] <= is_prefetch && w_done && !do_hit && !do_alloc;
      end
    end

    always_ff @(posedge clk) begin
      if (is_prefetch && w_done) begin
        pref.drop_tx[h] <= w_req.tx;
        pref.drop_ty[h] <= w_req.ty;
      end
    end

    assign ev_lookup[h] = is_demand && (do_hit || do_alloc);
    assign ev_miss[h] = is_demand && do_alloc;
    assign ev_pref_fill[h] = is_prefetch && do_alloc;
    assign ev_pf_late[h]   = is_demand && do_hit
        && (merge ? last_alloc_pref : (w_hit_pending && w_hit_pf_fill));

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
    assign dbg_rsp[h] = (w_valid && !discard && is_debug) || dbg_direct_write[h];
    assign dbg_data[h] = w_dbg_data;

    // ========================================================================
    // Slot update
    // ========================================================================
    assign done_here = fill_done.done_valid && (fill_done.done_slot[SLOT_W-1] == HALF_W'(h));
    assign done_set = fill_done.done_slot[HALF_ADDR_W-1:WAY_W];
    assign done_way = fill_done.done_slot[WAY_W-1:0];
    assign pin_here = dir.pin_valid[h] && !discard;
    assign pin_set = dir.pin_addr[h][HALF_ADDR_W-1:WAY_W];
    assign pin_way = dir.pin_addr[h][WAY_W-1:0];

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
        st_stamp[pin_set][pin_way] <= epoch;
      end

      if (do_hit) begin
        st_stamp[w_set][hit_way] <= touch_stamp;
        if (is_demand) begin
          st_pin[w_set][hit_way] <= w_req.seq;
        end
      end

      if (do_alloc) begin
        st_tag[w_set][victim]     <= w_tag;
        st_ticket[w_set][victim]  <= alloc_ticket[h];
        st_pf_fill[w_set][victim] <= is_prefetch;
        st_stamp[w_set][victim]   <= touch_stamp;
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
        .count    (fill_count[h])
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
  // Counter events
  // ==========================================================================
  assign cnt_lookup        = CNT_INC_W'(ev_lookup[0]) + CNT_INC_W'(ev_lookup[1]);
  assign cnt_miss          = CNT_INC_W'(ev_miss[0]) + CNT_INC_W'(ev_miss[1]);
  assign cnt_prefetch_fill = CNT_INC_W'(ev_pref_fill[0]) + CNT_INC_W'(ev_pref_fill[1]);
  assign cnt_pf_late       = CNT_INC_W'(ev_pf_late[0]) + CNT_INC_W'(ev_pf_late[1]);

  assign busy              = (|queue_busy) || (|fill_out_valid);

endmodule
