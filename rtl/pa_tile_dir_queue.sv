// ============================================================================
// pa_tile_dir_queue.sv : request queue and select stage of one directory half
// ============================================================================

module pa_tile_dir_queue
  import pa_pkg::*;
  import pa_cache_pkg::*;
  import pa_tile_dir_pkg::*;
#(
    parameter int unsigned HALF       = 0,
    parameter int unsigned FILL_DEPTH = 4
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            flush,
    input  logic                                            abort,
    input  logic                                            run,

    // ========================================================================
    // Demand lookup, prefetch and debug read
    // ========================================================================
    input  logic                                            req_valid,
    output logic                                            req_ready,
    input  logic                 [            TILE_X_W-1:0] req_tx,
    input  logic                 [            TILE_Y_W-1:0] req_ty,
    input  rtt_id_t                                         req_id,
    input  seq_t                                            req_seq,
    input  logic                                            pref_valid,
    output logic                                            pref_ready,
    input  logic                 [            TILE_X_W-1:0] pref_tx,
    input  logic                 [            TILE_Y_W-1:0] pref_ty,
    input  logic                                            pref_room,
    input  logic                 [$clog2(FILL_DEPTH+1)-1:0] fill_count,
    input  logic                 [              SLOT_W-1:0] dbg_slot,
    input  logic                                            dbg_pending,
    input  logic                                            dbg_queued,
    output logic                                            dbg_push,
    output logic                                            dbg_direct,
    output logic                                            dbg_direct_read,
    output logic                                            dbg_direct_write,
    output logic                                            busy,

    // ========================================================================
    // Select stage
    // ========================================================================
    output dir_req_t                                        s_req,
    output set_t                                            s_set,
    output logic                                            s_load,

    // ========================================================================
    // Read stage
    // ========================================================================
    input  set_t                                            r_set,
    output logic                                            r_valid,
    output dir_req_t                                        r_req,
    output tag_t                                            r_tag,
    output logic                                            r_hold,

    // ========================================================================
    // Write stage
    // ========================================================================
    input  logic                                            w_done,
    input  logic                                            w_replay,
    input  logic                                            do_alloc,
    input  set_t                                            w_set,
    input  tag_t                                            w_tag
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);

  logic discard;
  logic dbg_here;

  assign discard  = flush || abort;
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
  logic                     select_fire;

  assign queue_room = !discard && (queue_count < QueueCntW'(QueueDepth));

  always_comb begin
    dbg_req      = '0;
    dbg_req.kind = REQ_DEBUG;
    dbg_req.set  = dbg_slot[HALF_ADDR_W-1:WAY_W];
    dbg_req.way  = dbg_slot[WAY_W-1:0];
  end

  assign req_ready = rst_n && queue_room;
  assign dbg_push = rst_n && queue_room && !req_valid && dbg_pending && !dbg_queued
      && !dbg_direct_read && !dbg_direct_write && dbg_here;
  assign dbg_direct = rst_n && discard && dbg_pending && !dbg_queued && !dbg_direct_read
      && !dbg_direct_write && dbg_here;
  // A prefetch is taken only while the fill queue has room for it and for
  // every request ahead of it, so it never reaches the write stage without
  // room and is never dropped for that reason.
  assign pref_ready = rst_n && queue_room && run && pref_room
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
  assign s_req  = dbg_direct ? dbg_req : queue[QueuePtrW'(queue_head+queue_issued)];
  assign s_set  = s_req.set;
  assign s_load = select_fire || dbg_direct;

  // ==========================================================================
  // Select-to-read registers
  // ==========================================================================
  // A request of the set that the write stage allocates in, for another
  // tile, stays in the read stage for one more clock, in which its copy
  // takes the allocation. It then leaves with an exact set, where it would
  // otherwise have to replay.
  assign r_tag  = {r_req.tx[TILE_X_W-1-:TAG_X_W], r_req.ty};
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

  // A debug read while the queues are discarded goes straight to the read
  // stage and answers two clocks later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_direct_read  <= 1'b0;
      dbg_direct_write <= 1'b0;
    end else begin
      dbg_direct_read  <= dbg_direct;
      dbg_direct_write <= dbg_direct_read;
    end
  end

endmodule
