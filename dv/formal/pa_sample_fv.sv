// ============================================================================
// pa_sample_fv.sv : formal harness for the sample queue and sampler
// ============================================================================

module pa_sample_fv
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned TICKETS     = 2,
    parameter int unsigned FILL_BOUND  = 3,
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
      .in_tag     (rec_in.data.qx[0]),
      .issued     (retire.issued),
      .completed  (u_sampler.completed),
      .done_valid (fill.done_valid),
      .block      (store.block),
      .store_write(|store.fill_busy),
      .out_valid  (pix_out.valid),
      .out_ready  (pix_out.ready),
      .out_tag    (pix_out.data.qx[0])
  );

  // ==========================================================================
  // Reach
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_full_queue : cover (rec_valid && !rec_in.ready && u_prop.watching);
      c_watched_out : cover (u_prop.watch_out && u_sampler.cnt_ticket_wait == 1'b0 && issued != '0);
    end
  end

endmodule
