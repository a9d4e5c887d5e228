// ============================================================================
// pa_tile_dir_half.sv : lookup pipeline of one directory half
// ============================================================================

module pa_tile_dir_half
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned HALF       = 0,
    parameter int unsigned FILL_DEPTH = 4
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
           pa_frame_if.unit                                 frame,
           pa_fill_done_if.cache                            fill_done,
    input  logic                                            req_valid,
    output logic                                            req_ready,
    input  logic                 [            TILE_X_W-1:0] req_tx,
    input  logic                 [            TILE_Y_W-1:0] req_ty,
    input  rtt_id_t                                         req_id,
    input  seq_t                                            req_seq,
    output logic                                            rsp_valid,
    output rtt_id_t                                         rsp_id,
    output half_addr_t                                      rsp_addr,
    output ticket_t                                         rsp_ticket,
    output logic                                            rsp_pending,
    output logic                                            stalled,
    input  logic                                            writeback_valid,
    input  half_addr_t                                      writeback_addr,
    input  seq_t                                            writeback_seq,
    input  logic                                            pref_valid,
    output logic                                            pref_ready,
    input  logic                 [            TILE_X_W-1:0] pref_tx,
    input  logic                 [            TILE_Y_W-1:0] pref_ty,
    output logic                                            drop_valid,
    output logic                 [            TILE_X_W-1:0] drop_tx,
    output logic                 [            TILE_Y_W-1:0] drop_ty,
    output seq_t                                            drop_seq,
    input  logic                 [              SLOT_W-1:0] dbg_slot,
    input  logic                                            dbg_pending,
    input  logic                                            dbg_queued,
    output logic                                            dbg_push,
    output logic                                            dbg_rsp,
    output logic                 [          AXI_DATA_W-1:0] dbg_data,
    input  stamp_t                                          epoch,
    input  stamp_t                                          pf_stamp,
    input  stamp_t                                          recent_floor,
    input  seq_t                                            retired,
    input  logic                                            pref_room,
    output logic                                            pref_up,
    output logic                                            pref_down,
    input  ticket_t                                         alloc_ticket,
    output logic                                            alloc,
    output fill_req_t                                       alloc_fill,
    input  logic                                            fill_room,
    input  logic                 [$clog2(FILL_DEPTH+1)-1:0] fill_count,
    output logic                                            event_lookup,
    output logic                                            event_miss,
    output logic                                            event_prefetch_fill,
    output logic                                            event_pf_late,
    output logic                                            busy
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);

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

  function automatic seq_t newer(seq_t a, seq_t b);
    return (a > b) ? a : b;
  endfunction

  logic discard;
  logic dbg_here;

  assign discard  = frame.flush || frame.abort;
  assign dbg_here = dbg_slot[SLOT_W-1] == HALF_W'(HALF);

  // ==========================================================================
  // Request queue
  // ==========================================================================
  // Requests stay queued until the write stage completes them, so a replay
  // rewinds the read pointer to the head and keeps their order.
  dir_req_t                 queue            [QueueDepth];
  logic     [QueuePtrW-1:0] queue_head;
  logic     [QueueCntW-1:0] queue_count;
  logic     [QueueCntW-1:0] queue_issued;
  logic                     queue_room;
  logic                     queue_ahead;
  logic                     push;
  dir_req_t                 push_req;
  dir_req_t                 dbg_req;
  logic                     dbg_direct;
  logic                     dbg_direct_read;
  logic                     dbg_direct_write;
  logic                     select_fire;
  logic                     r_hold;
  logic                     w_done;
  logic                     w_replay;

  assign queue_room = !discard && (queue_count < QueueCntW'(QueueDepth));

  always_comb begin
    dbg_req      = '0;
    dbg_req.kind = REQ_DEBUG;
    dbg_req.set  = dbg_slot[HALF_ADDR_W-1:WAY_W];
    dbg_req.way  = dbg_slot[WAY_W-1:0];
  end

  assign req_ready = rst_n && queue_room;
  assign dbg_push = rst_n && queue_room && !req_valid && dbg_pending && !dbg_queued && dbg_here;
  assign dbg_direct = rst_n && discard && dbg_pending && !dbg_queued && !dbg_direct_read
      && !dbg_direct_write && dbg_here;
  // A prefetch is taken only while the fill queue has room for it and for
  // every request ahead of it, so it never reaches the write stage without
  // room and is never dropped for that reason.
  assign pref_ready = rst_n && queue_room && frame.run && pref_room
      && ((QueueCntW + 1)'(fill_count) + (QueueCntW + 1)'(queue_count)
          < (QueueCntW + 1)'(FILL_DEPTH))
      && !req_valid && !dbg_push;

  always_comb begin
    push     = 1'b0;
    push_req = '0;
    if (req_valid && req_ready) begin
      push          = 1'b1;
      push_req.kind = REQ_DEMAND;
      push_req.tx   = req_tx;
      push_req.ty   = req_ty;
      push_req.set  = tile_set(req_tx[HALF_W+:SET_W], req_ty[SET_W-1:0]);
      push_req.seq  = req_seq;
      push_req.id   = req_id;
    end else if (dbg_push) begin
      push     = 1'b1;
      push_req = dbg_req;
    end else if (pref_valid && pref_ready) begin
      push          = 1'b1;
      push_req.kind = REQ_PREFETCH;
      push_req.tx   = pref_tx;
      push_req.ty   = pref_ty;
      push_req.set  = tile_set(pref_tx[HALF_W+:SET_W], pref_ty[SET_W-1:0]);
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

  assign busy = queue_count != '0;

  // ==========================================================================
  // Select stage
  // ==========================================================================
  dir_req_t s_req;
  set_t     s_set;
  logic     s_load;

  assign s_req  = dbg_direct ? dbg_req : queue[QueuePtrW'(queue_head+queue_issued)];
  assign s_set  = s_req.set;
  assign s_load = select_fire || dbg_direct;

  // Writes of this clock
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
  set_t                       done_set;
  way_t                       done_way;
  logic                       pin_here;
  set_t                       pin_set;
  way_t                       pin_way;

  // Set copy of the read stage
  set_t                       r_set;
  dir_slot_t [CACHE_WAYS-1:0] r_way;
  way_t                       r_newest;

  pa_tile_dir_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (frame.flush),
      .select_valid   (s_load),
      .select_set     (s_set),
      .read_set       (r_set),
      .read_ways      (r_way),
      .read_newest    (r_newest),
      .done_valid     (done_here),
      .done_set       (done_set),
      .done_way       (done_way),
      .done_error     (fill_done.done_err),
      .writeback_valid(pin_here),
      .writeback_set  (pin_set),
      .writeback_way  (pin_way),
      .writeback_seq  (writeback_seq),
      .writeback_stamp(epoch),
      .write_set      (w_set),
      .write_tag      (w_tag),
      .write_seq      (w_req.seq),
      .write_stamp    (touch_stamp),
      .write_demand   (is_demand),
      .write_prefetch (is_prefetch),
      .hit_valid      (do_hit),
      .hit_way        (hit_way),
      .alloc_valid    (do_alloc),
      .alloc_way      (victim),
      .alloc_ticket   (alloc_ticket)
  );

  // ==========================================================================
  // Select-to-read registers
  // ==========================================================================
  // A request of the set that the write stage allocates in, for another
  // tile, stays in the read stage for one more clock, in which its copy
  // takes the allocation. It then leaves with an exact set, where it would
  // otherwise have to replay.
  logic     r_valid;
  dir_req_t r_req;
  tag_t     r_tag;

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

  // ==========================================================================
  // Read stage
  // ==========================================================================
  // The read stage resolves the tag match and the victim from the copy,
  // so the write stage only chooses the outcome.
  way_mask_t       r_hit_vec;
  way_t            r_hit_way;
  logic            r_victim_found;
  way_t            r_victim;
  logic            r_victim_pref;
  logic            r_victim_live;
  seq_t      [1:0] r_pin_part;

  assign r_tag = {r_req.tx[TILE_X_W-1-:TAG_X_W], r_req.ty};

  pa_tile_dir_read u_read (
      .ways             (r_way),
      .newest           (r_newest),
      .tag              (r_tag),
      .recent_floor     (recent_floor),
      .retired          (retired),
      .exclude_valid    (do_hit && (w_set == r_set)),
      .exclude_way      (hit_way),
      .hit_ways         (r_hit_vec),
      .hit_way          (r_hit_way),
      .victim_found     (r_victim_found),
      .victim           (r_victim),
      .victim_prefetched(r_victim_pref),
      .victim_live      (r_victim_live),
      .pin_parts        (r_pin_part)
  );

  // ==========================================================================
  // Read-to-write registers
  // ==========================================================================
  // A request read under a replay or a hold is dropped with its valid bit.
  logic                w_valid;
  logic                w_hit;
  way_t                w_hit_way;
  logic                w_hit_pending;
  ticket_t             w_hit_ticket;
  logic                w_hit_pref;
  logic                w_hit_pf_fill;
  logic                victim_found;
  logic                w_victim_pref;
  logic                w_victim_live;
  seq_t          [1:0] w_pin_part;
  seq_t                w_pin_writeback;
  seq_t                w_pin_hit;
  dir_readback_t       w_dbg_data;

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

  // The copy misses the pins that the write stage and a table write-back set
  // in the read clock, so they join the newest pin in the write stage. No
  // allocation in the set comes before a drop, because the request behind
  // it merges or is held.
  always_ff @(posedge clk) begin
    if (r_valid && !r_hold) begin
      w_req           <= r_req;
      w_tag           <= r_tag;
      w_hit           <= r_hit_vec != '0;
      w_hit_way       <= r_hit_way;
      w_hit_pending   <= r_way[r_hit_way].state == SLOT_PENDING;
      w_hit_ticket    <= r_way[r_hit_way].ticket;
      w_hit_pref      <= r_way[r_hit_way].pref;
      w_hit_pf_fill   <= r_way[r_hit_way].pf_fill;
      victim_found    <= r_victim_found;
      victim          <= r_victim;
      w_victim_pref   <= r_victim_pref;
      w_victim_live   <= r_victim_live;
      w_pin_part      <= r_pin_part;
      w_pin_writeback <= (pin_here && (pin_set == r_set)) ? writeback_seq : '0;
      w_pin_hit       <= (do_hit && is_demand && (w_set == r_set)) ? w_req.seq : '0;
    end
  end

  // Directory entry of a debug read
  way_t dbg_way;

  assign dbg_way = r_req.way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_direct_read  <= 1'b0;
      dbg_direct_write <= 1'b0;
    end else begin
      dbg_direct_read  <= dbg_direct;
      dbg_direct_write <= dbg_direct_read;
    end
  end

  always_ff @(posedge clk) begin
    if ((r_valid || dbg_direct_read) && (r_req.kind == REQ_DEBUG)) begin
      w_dbg_data <= '{
          zero: '0,
          prefetched: r_way[dbg_way].pref,
          held: r_way[dbg_way].held,
          pin_valid: r_way[dbg_way].pin_valid,
          pin: r_way[dbg_way].pin,
          ticket: r_way[dbg_way].ticket,
          ty: r_way[dbg_way].tag[TILE_Y_W-1:0],
          tx: {
            r_way[dbg_way].tag[TAG_W-1-:TAG_X_W],
            set_column(r_set, r_way[dbg_way].tag[SET_W-1:0]),
            HALF_W'(HALF)
          },
          state: r_way[dbg_way].state
      };
    end
  end

  // ==========================================================================
  // Write stage
  // ==========================================================================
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

  // ==========================================================================
  // Decision
  // ==========================================================================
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
      end else if (is_prefetch && (!victim_found || !fill_room || !pref_room
                   || w_victim_live)) begin
        w_done = 1'b1;
      end else if (!victim_found || !fill_room) begin
        w_replay  = 1'b1;
        no_victim = 1'b1;
      end else begin
        w_done   = 1'b1;
        do_alloc = 1'b1;
      end
    end
  end

  assign alloc = do_alloc;
  assign alloc_fill = '{
          tx: w_req.tx,
          ty: w_req.ty,
          slot: {HALF_W'(HALF), w_set, victim},
          ticket: alloc_ticket
      };

  assign pref_up = do_alloc && is_prefetch;
  assign pref_down = (do_alloc && w_victim_pref)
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
      last_ticket     <= alloc_ticket;
      last_alloc_pref <= is_prefetch;
    end
  end

  // ==========================================================================
  // Dropped prefetch report
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= is_prefetch && w_done && !do_hit && !do_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (is_prefetch && w_done) begin
      drop_tx  <= w_req.tx;
      drop_ty  <= w_req.ty;
      drop_seq <= newer(newer(w_pin_part[0], w_pin_part[1]), newer(w_pin_writeback, w_pin_hit));
    end
  end

  assign event_lookup = is_demand && (do_hit || do_alloc);
  assign event_miss = is_demand && do_alloc;
  assign event_prefetch_fill = is_prefetch && do_alloc;
  assign event_pf_late       = is_demand && do_hit
      && (merge ? last_alloc_pref : (w_hit_pending && w_hit_pf_fill));

  // ==========================================================================
  // Lookup response
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      rsp_valid <= 1'b0;
      w_stall   <= 1'b0;
    end else begin
      rsp_valid <= is_demand && (do_hit || do_alloc);
      if (is_demand && w_valid && !w_replay) begin
        w_stall <= 1'b0;
      end else if (no_victim && is_demand) begin
        w_stall <= 1'b1;
      end
    end
  end

  assign stalled = w_stall;

  always_ff @(posedge clk) begin
    if (is_demand && (do_hit || do_alloc)) begin
      rsp_id      <= w_req.id;
      rsp_addr    <= {w_set, do_alloc ? victim : hit_way};
      rsp_ticket  <= do_alloc ? alloc_ticket : hit_ticket;
      rsp_pending <= do_alloc || hit_pending;
    end
  end

  // ==========================================================================
  // Debug readback
  // ==========================================================================
  assign dbg_rsp   = (w_valid && !discard && is_debug) || dbg_direct_write;
  assign dbg_data  = w_dbg_data;

  // ==========================================================================
  // Slot writes
  // ==========================================================================
  assign done_here = fill_done.done_valid && (fill_done.done_slot[SLOT_W-1] == HALF_W'(HALF));
  assign done_set  = fill_done.done_slot[HALF_ADDR_W-1:WAY_W];
  assign done_way  = fill_done.done_slot[WAY_W-1:0];
  assign pin_here  = writeback_valid && !discard;
  assign pin_set   = writeback_addr[HALF_ADDR_W-1:WAY_W];
  assign pin_way   = writeback_addr[WAY_W-1:0];

endmodule
