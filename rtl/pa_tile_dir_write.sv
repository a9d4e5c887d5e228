// ============================================================================
// pa_tile_dir_write.sv : write stage of one directory half
// ============================================================================

// The write stage takes the tag match and the victim that the read stage
// resolved from its set copy, chooses the outcome (hit, merge, allocation,
// drop or replay) and drives the slot writes, the fill allocation, the
// lookup response, the dropped-prefetch report and the debug readback.
module pa_tile_dir_write
  import pa_pkg::*;
  import pa_cache_pkg::*;
  import pa_tile_dir_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic                                   abort,

    // ========================================================================
    // Read stage
    // ========================================================================
    input  logic                                   r_valid,
    input  logic                                   r_hold,
    input  dir_req_t                               r_req,
    input  tag_t                                   r_tag,
    input  set_t                                   r_set,
    input  dir_slot_t     [CACHE_WAYS-1:0]         r_way,
    input  logic          [CACHE_WAYS-1:0]         r_hit_vec,
    input  way_t                                   r_hit_way,
    input  logic                                   r_victim_found,
    input  way_t                                   r_victim,
    input  logic                                   r_victim_pref,
    input  logic                                   r_victim_live,
    input  seq_t          [           1:0]         r_pin_part,
    input  logic                                   dbg_direct_read,
    input  logic                                   dbg_direct_write,

    // ========================================================================
    // Write stage outcome
    // ========================================================================
    output logic                                   w_valid,
    output dir_req_t                               w_req,
    output tag_t                                   w_tag,
    output set_t                                   w_set,
    output logic                                   w_done,
    output logic                                   w_replay,
    output logic                                   do_hit,
    output logic                                   do_alloc,
    output way_t                                   hit_way,
    output way_t                                   victim,
    output logic                                   is_demand,
    output logic                                   is_prefetch,
    output logic                                   is_debug,
    output stamp_t                                 touch_stamp,
    output logic                                   merge,
    output logic                                   hit_pending,
    output logic                                   no_victim,
    output logic                                   exclude_valid,

    // ========================================================================
    // Slot writes of a fill completion and a table write-back
    // ========================================================================
    input  logic                                   fill_done_valid,
    input  logic          [    SLOT_W-1:0]         fill_done_slot,
    input  logic                                   writeback_valid,
    input  half_addr_t                             writeback_addr,
    input  seq_t                                   writeback_seq,
    output logic                                   done_here,
    output set_t                                   done_set,
    output way_t                                   done_way,
    output logic                                   pin_here,
    output set_t                                   pin_set,
    output way_t                                   pin_way,

    // ========================================================================
    // Replacement age, prefetch budget and allocation
    // ========================================================================
    input  stamp_t                                 epoch,
    input  stamp_t                                 pf_stamp,
    input  logic                                   pref_room,
    input  logic                                   fill_room,
    input  ticket_t                                alloc_ticket,
    output logic                                   alloc,
    output fill_req_t                              alloc_fill,
    output logic                                   pref_up,
    output logic                                   pref_down,

    // ========================================================================
    // Lookup response, dropped prefetch, debug readback and events
    // ========================================================================
    output logic                                   rsp_valid,
    output rtt_id_t                                rsp_id,
    output half_addr_t                             rsp_addr,
    output ticket_t                                rsp_ticket,
    output logic                                   rsp_pending,
    output logic                                   stalled,
    output logic                                   drop_valid,
    output logic          [  TILE_X_W-1:0]         drop_tx,
    output logic          [  TILE_Y_W-1:0]         drop_ty,
    output seq_t                                   drop_seq,
    output logic                                   dbg_rsp,
    output logic          [AXI_DATA_W-1:0]         dbg_data,
    output logic                                   event_lookup,
    output logic                                   event_miss,
    output logic                                   event_prefetch_fill,
    output logic                                   event_pf_late
);

  logic discard;

  assign discard = flush || abort;

  // ==========================================================================
  // Read-to-write registers
  // ==========================================================================
  // A request read under a replay or a hold is dropped with its valid bit.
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
  logic    hit;
  ticket_t hit_ticket;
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

  // The way that the write stage hits in this clock is excluded from the
  // victim choice of the read stage.
  assign exclude_valid = do_hit && (w_set == r_set);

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
  assign done_here = fill_done_valid && (fill_done_slot[SLOT_W-1] == HALF_W'(HALF));
  assign done_set  = fill_done_slot[HALF_ADDR_W-1:WAY_W];
  assign done_way  = fill_done_slot[WAY_W-1:0];
  assign pin_here  = writeback_valid && !discard;
  assign pin_set   = writeback_addr[HALF_ADDR_W-1:WAY_W];
  assign pin_way   = writeback_addr[WAY_W-1:0];

endmodule
