// ============================================================================
// pa_sample_prop_chk.sv : bounded in-order service of queued quads
// ============================================================================

module pa_sample_prop_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = SAMPLE_QUEUE_DEPTH,
    parameter int unsigned TICKETS     = FILL_RING_ENTRIES,
    parameter int unsigned FILL_BOUND  = 64,
    parameter int unsigned READY_GAP   = 4,
    parameter int unsigned QUAD_ID_W   = OUT_Y_W + OUT_QX_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    discard,
    input logic                    pick,
    input logic                    in_valid,
    input logic                    in_ready,
    input logic                    in_last,
    input logic                    in_wait,
    input ticket_t                 in_ticket,
    input logic    [QUAD_ID_W-1:0] in_tag,
    input ticket_t                 issued,
    input logic                    done_valid,
    input ticket_t                 done_ticket,
    input logic                    block,
    input logic                    store_write,
    input logic                    out_valid,
    input logic                    out_ready,
    input logic    [QUAD_ID_W-1:0] out_tag
);

  // A quad is served once its last record has entered the queue. It waits
  // for the fills already in flight, then for every quad ahead of it in the
  // queue, the sampler and its output buffer, one compositor grant each.
  // Clocks in which a fill writes the store are not counted, because each
  // of them can hold the sampler for one clock.
  localparam int unsigned OutSlots = 8;
  localparam int unsigned Latency = 8;
  localparam int unsigned BOUND = TICKETS * FILL_BOUND +
      (QUEUE_DEPTH + OutSlots + 1) * READY_GAP + Latency;
  localparam int unsigned AgeW = $clog2(BOUND + 2);
  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + OutSlots + 2) + 1;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [CountW-1:0] count_t;

  // ==========================================================================
  // Ticket completions
  // ==========================================================================
  // The completed count is kept here from the completions seen at the port,
  // so a sampler that loses one still waits on a ticket that the checker
  // knows to be complete, and its quads run out of their bound. Completions
  // stop at an abort and the count starts again from 0 at the flush.
  ticket_t completions;
  logic    fill_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      completions <= '0;
    end else if (done_valid) begin
      completions <= completions + 1'b1;
    end
  end

  assign fill_pending = issued != completions;

  function automatic logic in_flight(ticket_t ticket);
    return ticket_t'(ticket - completions) < ticket_t'(issued - completions);
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The bound holds while the oldest fill in flight completes within
  // FILL_BOUND clocks, the compositor is ready at least once in every
  // READY_GAP clocks and no debug read takes the store.
  typedef logic [$clog2(FILL_BOUND+2)-1:0] fill_age_t;
  typedef logic [$clog2(READY_GAP+1)-1:0] ready_gap_t;

  fill_age_t  fill_age;
  ready_gap_t ready_gap;
  logic       env_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || discard || done_valid || !fill_pending) begin
      fill_age <= '0;
    end else if (fill_age <= fill_age_t'(FILL_BOUND)) begin
      fill_age <= fill_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || out_ready) begin
      ready_gap <= '0;
    end else if (ready_gap != ready_gap_t'(READY_GAP)) begin
      ready_gap <= ready_gap + 1'b1;
    end
  end

  assign env_ok = fill_age <= fill_age_t'(FILL_BOUND) && ready_gap < ready_gap_t'(READY_GAP) &&
      !block;

  // ==========================================================================
  // Quad ticket
  // ==========================================================================
  // The newest ticket waited on by the records of the quad now entering.
  // Tickets are ordered by their distance below the next ticket, which
  // stays valid while the records of one quad enter.
  logic    quad_wait;
  ticket_t quad_ticket;
  logic    rec_in;
  logic    rec_newer;
  logic    merged_wait;
  ticket_t merged_ticket;

  assign rec_in = in_valid && in_ready;
  assign rec_newer = ticket_t'(issued - in_ticket) < ticket_t'(issued - quad_ticket);
  assign merged_wait = quad_wait || in_wait;
  assign merged_ticket = (in_wait && (!quad_wait || rec_newer)) ? in_ticket : quad_ticket;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      quad_wait   <= 1'b0;
      quad_ticket <= '0;
    end else if (rec_in) begin
      quad_wait   <= merged_wait && !in_last;
      quad_ticket <= merged_ticket;
    end
  end

  // ==========================================================================
  // Watched quad
  // ==========================================================================
  // One quad at a time is watched, picked freely among those that enter.
  // Quads are counted in and out, so the watched quad must leave as the
  // quad of its own index.
  count_t                 quads_in;
  count_t                 quads_out;
  logic                   watching;
  count_t                 watch_index;
  logic   [QUAD_ID_W-1:0] watch_tag;
  logic                   watch_wait;
  ticket_t                watch_ticket;
  age_t                   watch_age;
  logic                   quad_in;
  logic                   quad_out;
  logic                   watch_out;

  assign quad_in   = rec_in && in_last;
  assign quad_out  = out_valid && out_ready;
  assign watch_out = watching && quad_out && quads_out == watch_index;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      quads_in  <= '0;
      quads_out <= '0;
    end else begin
      quads_in  <= quads_in + count_t'(quad_in);
      quads_out <= quads_out + count_t'(quad_out);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || discard || !env_ok || watch_out) begin
      watching <= 1'b0;
    end else if (!watching && quad_in && pick) begin
      watching     <= 1'b1;
      watch_index  <= quads_in;
      watch_tag    <= in_tag;
      watch_wait   <= merged_wait;
      watch_ticket <= merged_ticket;
      watch_age    <= '0;
    end else if (watching && !store_write && watch_age <= age_t'(BOUND)) begin
      watch_age <= watch_age + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A quad that leaves has read the store after the fills it waits on, and
  // a completed ticket stays out of the window until the count wraps.
`ifdef FORMAL
  always_comb begin
    if (rst_n && !discard) begin
      a_done_order : assert (!done_valid || (fill_pending && done_ticket == completions));
    end
    if (rst_n && !discard && env_ok) begin
      a_quad_served : assert (!watching || watch_age < age_t'(BOUND));
      a_quad_in_order : assert (!watch_out || out_tag == watch_tag);
      a_quad_released : assert (!watch_out || !watch_wait || !in_flight(watch_ticket));
    end
  end
`else
  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
      done_valid |-> fill_pending && done_ticket == completions)
  else
    $error(
        "sample path: completion of ticket %0d with %0d completed and %0d issued",
        done_ticket,
        completions,
        issued
    );

  a_quad_served :
  assert property (@(posedge clk) disable iff (!rst_n || discard || !env_ok)
      watching |-> watch_age < age_t'(BOUND))
  else $error("sample path: quad %0d waiting for %0d clocks", watch_index, watch_age);

  a_quad_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || discard || !env_ok)
      watch_out |-> out_tag == watch_tag)
  else $error("sample path: quad %0d left out of order", watch_index);

  a_quad_released :
  assert property (@(posedge clk) disable iff (!rst_n || discard || !env_ok)
      watch_out && watch_wait |-> !in_flight(watch_ticket))
  else $error("sample path: quad %0d left before ticket %0d completed", watch_index, watch_ticket);
`endif

endmodule
