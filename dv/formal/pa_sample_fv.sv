// ============================================================================
// pa_sample_fv.sv : formal harness for the sample queue and sampler
// ============================================================================

module pa_sample_fv
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned TICKETS     = 2,
    parameter int unsigned FILL_BOUND  = 2,
    parameter int unsigned READY_GAP   = 2
) (
    input logic       clk,
    input logic       pick,
    input logic       rec_valid,
    input logic       rec_last,
    input logic       rec_wait,
    input logic       rec_older,
    input logic       rec_parity,
    input logic [3:0] rec_need,
    input logic       fill_issue,
    input logic       fill_write,
    input logic       fill_half,
    input logic       fill_done,
    input logic       pix_ready
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic [1:0] boot = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) begin
      boot <= boot + 1'b1;
    end
  end

  assign rst_n = boot == 2'd2;

  // ==========================================================================
  // Fills
  // ==========================================================================
  // Tickets are issued with at most TICKETS in flight. The oldest ticket
  // writes the store once, on one half, and completes at least one clock
  // later and within FILL_BOUND clocks of becoming the oldest.
  pa_fill_done_if fill ();
  pa_retire_if retire ();

  ticket_t                            issued;
  ticket_t                            completed;
  logic                               written;
  logic    [$clog2(FILL_BOUND+1)-1:0] oldest_age;
  logic                               pending;
  logic                               issue;
  logic                               write;
  logic                               done;

  assign pending = issued != completed;
  assign issue   = fill_issue && ticket_t'(issued - completed) < ticket_t'(TICKETS);
  assign write   = fill_write && pending && !written;
  assign done    = fill_done && pending && written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued     <= '0;
      completed  <= '0;
      written    <= 1'b0;
      oldest_age <= '0;
    end else begin
      issued <= issued + ticket_t'(issue);
      if (done) begin
        completed  <= completed + 1'b1;
        written    <= 1'b0;
        oldest_age <= '0;
      end else begin
        written <= written || write;
        if (pending && oldest_age != FILL_BOUND) begin
          oldest_age <= oldest_age + 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume (!rst_n || !pending || oldest_age != FILL_BOUND || done);
  end

  assign retire.issued    = issued;
  assign fill.wr_valid    = 1'b0;
  assign fill.wr_slot     = '0;
  assign fill.wr_data     = '0;
  assign fill.done_valid  = done;
  assign fill.done_ticket = completed;
  assign fill.done_slot   = '0;
  assign fill.done_err    = 1'b0;

  // ==========================================================================
  // Records
  // ==========================================================================
  // A record that waits names the newest ticket or the one before it, both
  // issued before the record. Only the first channel reads the store, at
  // row phase 0, which still reaches both halves, the unit in which a fill
  // write holds the sampler. The
  // quad that the checker starts to watch is marked in its column, and
  // every other quad is not, which is enough to catch a quad lost,
  // repeated or passed.
  logic mark;

  assign mark = pick && rec_last && !u_prop.watching;

  pa_rec_if rec_in ();
  pa_rec_if rec_queued ();
  pa_frame_if frame ();

  always_comb begin
    rec_in.valid                  = rec_valid;
    rec_in.data                   = '0;
    rec_in.data.qx                = OUT_QX_W'(mark);
    rec_in.data.last              = rec_last;
    rec_in.data.wait_ticket       = rec_wait;
    rec_in.data.ticket            = issued - ticket_t'(1) - ticket_t'(rec_older);
    rec_in.data.win[0].col_parity = rec_parity;
    rec_in.data.win[0].need       = rec_need;
  end

  assign frame.flush = 1'b0;
  assign frame.run   = 1'b1;
  assign frame.abort = 1'b0;
  assign frame.frame = '0;

  // ==========================================================================
  // Store
  // ==========================================================================
  pa_store_rd_if store ();

  assign store.rdata     = '0;
  assign store.rerr      = '0;
  assign store.fill_busy = write ? (CACHE_HALVES'(1) << fill_half) : '0;
  assign store.block     = 1'b0;

  // ==========================================================================
  // Compositor
  // ==========================================================================
  pa_pix_if pix_out ();

  logic [$clog2(READY_GAP)-1:0] ready_gap;

  always_ff @(posedge clk) begin
    if (!rst_n || pix_ready) begin
      ready_gap <= '0;
    end else begin
      ready_gap <= ready_gap + 1'b1;
    end
  end

  always_comb begin
    assume (ready_gap != READY_GAP - 1 || pix_ready);
  end

  assign pix_out.ready = pix_ready;

  // ==========================================================================
  // Units
  // ==========================================================================
  logic queue_busy;
  logic sampler_busy;
  logic cnt_ticket_wait;

  pa_sample_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (frame),
      .rec_in (rec_in),
      .rec_out(rec_queued),
      .busy   (queue_busy)
  );

  pa_sampler u_sampler (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame          (frame),
      .border_color   ('0),
      .fallback_color ('0),
      .rec_in         (rec_queued),
      .fill           (fill),
      .store          (store),
      .retire         (retire),
      .pix_out        (pix_out),
      .cnt_ticket_wait(cnt_ticket_wait),
      .busy           (sampler_busy)
  );

  // ==========================================================================
  // Property
  // ==========================================================================
  pa_sample_prop_chk #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .TICKETS    (TICKETS),
      .FILL_BOUND (FILL_BOUND),
      .READY_GAP  (READY_GAP),
      .QUAD_ID_W  (1)
  ) u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .discard    (1'b0),
      .pick       (pick),
      .in_valid   (rec_in.valid),
      .in_ready   (rec_in.ready),
      .in_last    (rec_in.data.last),
      .in_wait    (rec_in.data.wait_ticket),
      .in_ticket  (rec_in.data.ticket),
      .in_tag     (rec_in.data.qx[0]),
      .issued     (retire.issued),
      .done_valid (fill.done_valid),
      .done_ticket(fill.done_ticket),
      .block      (store.block),
      .store_write(|store.fill_busy),
      .out_valid  (pix_out.valid),
      .out_ready  (pix_out.ready),
      .out_tag    (pix_out.data.qx[0])
  );

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // These close the induction of the order proof. The places that can hold
  // a quad are listed oldest first: the sampler output buffer, the filter
  // stages, the window and read stages, the head record and the queue. The
  // quads held there are the quads counted in and not yet out, the watched
  // quad is found at its own index, and both buffers keep their pointers
  // and the output credit consistent.
  localparam int unsigned OutSlots = 8;
  localparam int unsigned FilterStages = 3;
  localparam int unsigned Stages = FilterStages + 3;
  localparam int unsigned Places = OutSlots + Stages + QUEUE_DEPTH;
  localparam int unsigned OutPtrW = $clog2(OutSlots);
  localparam int unsigned QueuePtrW = $clog2(QUEUE_DEPTH);

  if (QUEUE_DEPTH != 2 ** QueuePtrW) begin : g_bad_depth
    $error("pa_sample_fv walks the queue with a power-of-two depth");
  end

  typedef logic [$clog2(QUEUE_DEPTH+OutSlots+2):0] quad_count_t;

  logic        [Places-1:0] place_quad;
  logic        [Places-1:0] place_tag;
  quad_count_t              quads_held;
  quad_count_t              watch_place;
  logic                     watch_found;
  logic                     watch_place_tag;
  logic                     out_pointers_ok;
  logic                     queue_pointers_ok;
  logic                     out_credit_ok;

  always_comb begin
    for (int i = 0; i < OutSlots; i++) begin
      samp_quad_t entry;
      entry = u_sampler.u_merge.u_out.g_flops.mem[
          OutPtrW'(u_sampler.u_merge.u_out.read_pointer+OutPtrW'(i))
      ];
      place_quad[i] = i < int'(u_sampler.out_count);
      place_tag[i] = entry.qx[0];
    end

    for (int s = 0; s < FilterStages; s++) begin
      int stage;
      stage = FilterStages - 1 - s;
      place_quad[OutSlots+s] = u_sampler.u_merge.filt_valid[stage]
          && u_sampler.u_merge.filt_info[stage].last;
      place_tag[OutSlots+s] = u_sampler.u_merge.filt_info[stage].qx[0];
    end
    place_quad[OutSlots+FilterStages] = u_sampler.u_merge.win_valid
        && u_sampler.u_merge.win_info.last;
    place_tag[OutSlots+FilterStages] = u_sampler.u_merge.win_info.qx[0];
    place_quad[OutSlots+FilterStages+1] = u_sampler.read_valid && u_sampler.u_merge.read_info.last;
    place_tag[OutSlots+FilterStages+1] = u_sampler.u_merge.read_info.qx[0];
    place_quad[OutSlots+FilterStages+2] = u_sampler.head_valid && u_sampler.head.last;
    place_tag[OutSlots+FilterStages+2] = u_sampler.head.qx[0];

    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      quad_rec_t entry;
      entry = u_queue.u_fifo.g_flops.mem[QueuePtrW'(u_queue.u_fifo.read_pointer+QueuePtrW'(i))];
      place_quad[OutSlots+Stages+i] = i < int'(u_queue.u_fifo.count) && entry.last;
      place_tag[OutSlots+Stages+i] = entry.qx[0];
    end
  end

  assign watch_place = quad_count_t'(u_prop.watch_index - u_prop.quads_out);

  always_comb begin
    quads_held      = '0;
    watch_found     = 1'b0;
    watch_place_tag = 1'b0;
    for (int i = 0; i < Places; i++) begin
      if (place_quad[i]) begin
        if (quads_held == watch_place) begin
          watch_found     = 1'b1;
          watch_place_tag = place_tag[i];
        end
        quads_held = quads_held + 1'b1;
      end
    end
  end

  assign out_pointers_ok = u_sampler.u_merge.u_out.count <= OutSlots &&
      u_sampler.u_merge.u_out.write_pointer
      == OutPtrW'(u_sampler.u_merge.u_out.read_pointer
                  + OutPtrW'(u_sampler.u_merge.u_out.count));
  assign queue_pointers_ok = u_queue.u_fifo.count <= QUEUE_DEPTH &&
      u_queue.u_fifo.write_pointer
      == QueuePtrW'(u_queue.u_fifo.read_pointer + QueuePtrW'(u_queue.u_fifo.count));
  assign out_credit_ok = 5'(u_sampler.in_flight) + 5'(u_sampler.out_count) <= 5'(OutSlots);

  always_comb begin
    if (rst_n) begin
      a_quads_held : assert (quads_held == quad_count_t'(u_prop.quads_in - u_prop.quads_out));
      a_watch_place :
      assert (!u_prop.watching || (watch_found && watch_place_tag == u_prop.watch_tag));
      a_out_pointers : assert (out_pointers_ok);
      a_queue_pointers : assert (queue_pointers_ok);
      a_out_credit : assert (out_credit_ok);
      a_completions : assert (u_prop.completions == completed);
      a_ticket_window : assert (ticket_t'(issued - completed) <= ticket_t'(TICKETS));
    end
  end

  // ==========================================================================
  // Service deadline
  // ==========================================================================
  // Every place is given the latest clock, counted from now, by which its
  // quad leaves, and the head and queue records the latest clock by which
  // they issue. A quad leaves at most READY_GAP clocks after the quad ahead
  // of it, and at most READY_GAP - 1 clocks after it reaches the output
  // buffer, Stages clocks after its issue. A record issues at the earliest
  // one clock after the record ahead of it, and only once its ticket has
  // completed and the output buffer has room. Every estimate falls by at
  // least one in each clock, except that the head may be held in a clock in
  // which a fill writes the store, and such clocks do not add to the age.
  localparam int unsigned HeadPlace = OutSlots + Stages - 1;
  localparam int unsigned TicketReach = 16;

  typedef logic [6:0] clocks_t;
  typedef logic [$clog2(OutSlots+QUEUE_DEPTH+2)-1:0] holder_t;

  logic    [Places-1:0] place_record;
  logic    [Places-1:0] place_wait;
  ticket_t [Places-1:0] place_ticket;
  clocks_t [Places-1:0] place_issue;
  clocks_t [Places-1:0] place_exit;
  logic    [Places-1:0] place_recent;
  clocks_t              watch_exit;
  logic                 watch_in_time;
  logic                 tickets_recent;
  logic                 fill_age_ok;

  always_comb begin
    place_record = '0;
    place_wait   = '0;
    place_ticket = '0;

    place_record[HeadPlace] = u_sampler.head_valid;
    place_wait[HeadPlace]   = u_sampler.head.wait_ticket;
    place_ticket[HeadPlace] = u_sampler.head.ticket;

    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      quad_rec_t entry;
      entry = u_queue.u_fifo.g_flops.mem[QueuePtrW'(u_queue.u_fifo.read_pointer+QueuePtrW'(i))];
      place_record[HeadPlace+1+i] = i < int'(u_queue.u_fifo.count);
      place_wait[HeadPlace+1+i]   = entry.wait_ticket;
      place_ticket[HeadPlace+1+i] = entry.ticket;
    end
  end

  always_comb begin
    clocks_t     last_issue;
    clocks_t     last_exit;
    logic        quad_ahead;
    holder_t     holders;
    quad_count_t quads_seen;

    last_issue = '0;
    last_exit  = '0;
    quad_ahead = 1'b0;
    holders    = holder_t'(u_sampler.in_flight) + holder_t'(u_sampler.out_count);
    quads_seen = '0;
    watch_exit = '0;

    for (int p = 0; p < Places; p++) begin
      clocks_t own;
      clocks_t ticket_wait;
      clocks_t credit_wait;
      ticket_t position;

      // Issue of head and queue records
      position    = place_ticket[p] - completed;
      ticket_wait = '0;
      credit_wait = '0;
      if (place_wait[p] && position < ticket_t'(issued - completed)) begin
        ticket_wait = clocks_t'((32'(position) + 1) * (FILL_BOUND + 1)) - clocks_t'(oldest_age);
      end
      if (holders >= holder_t'(OutSlots)) begin
        credit_wait = clocks_t'(READY_GAP) * (clocks_t'(holders) - clocks_t'(OutSlots - 1))
            - clocks_t'(ready_gap);
      end

      place_issue[p] = '0;
      if (p >= HeadPlace && place_record[p]) begin
        place_issue[p] = (p == HeadPlace) ? '0 : last_issue + 1'b1;
        if (ticket_wait > place_issue[p]) begin
          place_issue[p] = ticket_wait;
        end
        if (credit_wait > place_issue[p]) begin
          place_issue[p] = credit_wait;
        end
        last_issue = place_issue[p];
        holders    = holders + 1'b1;
      end

      // Exit of quads
      if (p < OutSlots) begin
        own = clocks_t'(READY_GAP - 1) - clocks_t'(ready_gap);
      end else if (p < HeadPlace) begin
        own = clocks_t'(p - OutSlots + READY_GAP);
      end else begin
        own = place_issue[p] + clocks_t'(Stages + READY_GAP - 1);
      end

      place_exit[p] = own;
      if (quad_ahead && last_exit + clocks_t'(READY_GAP) > own) begin
        place_exit[p] = last_exit + clocks_t'(READY_GAP);
      end

      if (place_quad[p]) begin
        if (quads_seen == watch_place) begin
          watch_exit = place_exit[p];
        end
        last_exit  = place_exit[p];
        quad_ahead = 1'b1;
        quads_seen = quads_seen + 1'b1;
      end
    end
  end

  // A waiting record's ticket lies behind the next ticket, by fewer tickets
  // the longer the record may still wait, so a completed ticket cannot come
  // back into the window while the record is held.
  always_comb begin
    for (int p = 0; p < Places; p++) begin
      ticket_t behind;
      behind = issued - place_ticket[p];
      place_recent[p] = !place_record[p] || !place_wait[p] || (behind != '0 &&
          32'(behind) + 32'(place_issue[p]) <= TicketReach + 32'(ticket_t'(issued - completed)));
    end
  end

  assign tickets_recent = &place_recent;
  assign fill_age_ok    = 32'(oldest_age) <= FILL_BOUND;
  assign watch_in_time  = !u_prop.watching || 32'(u_prop.watch_age) + 32'(watch_exit) < u_prop.BOUND;

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_watch_in_time : assert (watch_in_time);
      a_tickets_recent : assert (tickets_recent);
      a_fill_age : assert (fill_age_ok);
      a_sampler_completed : assert (u_sampler.completed == completed);
    end
  end
`else
  a_watch_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) watch_in_time)
  else
    $error(
        "pa_sample_fv: quad %0d aged %0d may still wait %0d clocks",
        u_prop.watch_index,
        u_prop.watch_age,
        watch_exit
    );

  a_tickets_recent :
  assert property (@(posedge clk) disable iff (!rst_n) tickets_recent)
  else $error("pa_sample_fv: waiting record's ticket outside the recent window");

  a_fill_age :
  assert property (@(posedge clk) disable iff (!rst_n) fill_age_ok)
  else $error("pa_sample_fv: oldest fill aged %0d", oldest_age);

  a_sampler_completed :
  assert property (@(posedge clk) disable iff (!rst_n) u_sampler.completed == completed)
  else $error("pa_sample_fv: sampler counts %0d completions of %0d", u_sampler.completed, completed);
`endif

  // ==========================================================================
  // Reach
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_full_queue : cover (rec_valid && !rec_in.ready && u_prop.watching);
      c_watched_out : cover (u_prop.watch_out && u_sampler.cnt_ticket_wait == 1'b0 && issued != '0);
      c_long_service : cover (u_prop.watch_out && u_prop.watch_age >= 14);
    end
  end

endmodule
