// ============================================================================
// pa_scan_half.sv : prefetch tile port and retries of one cache half
// ============================================================================

module pa_scan_half
  import pa_pkg::*;
#(
    localparam int unsigned Cands       = 64,
    localparam int unsigned RetryDepth  = 4,
    localparam int unsigned RetryCountW = $clog2(RetryDepth + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   live,
    input  logic                   walk_moved,
    input  logic                   half,
    input  logic [   TILE_X_W-1:0] t_tx0,
    input  logic [   TILE_Y_W-1:0] t_ty0,
    input  logic [      Cands-1:0] t_mask,
    input  logic [    OUT_Y_W-1:0] t_y,
    input  logic [    PROBE_W-1:0] t_k,
    output logic [      Cands-1:0] taken,
    output logic                   pick,
    output logic                   pick_dup,
    input  logic [    OUT_Y_W-1:0] reach_line,
    input  logic [    OUT_X_W-1:0] reach_x,
    input  logic [ QUAD_SEQ_W-1:0] retired,
    output logic                   tile_valid,
    input  logic                   tile_ready,
    output logic [   TILE_X_W-1:0] tile_tx,
    output logic [   TILE_Y_W-1:0] tile_ty,
    input  logic                   tile_drop,
    input  logic [   TILE_X_W-1:0] drop_tx,
    input  logic [   TILE_Y_W-1:0] drop_ty,
    input  logic [ QUAD_SEQ_W-1:0] drop_seq,
    output logic                   accept,
    output logic                   retry_accept,
    output logic                   retry_lost,
    output logic                   offer_retry,
    output logic [    OUT_Y_W-1:0] offer_y,
    output logic [    PROBE_W-1:0] offer_k,
    output logic [RetryCountW-1:0] retry_fill
);

  localparam int unsigned Cols = 8;
  localparam int unsigned CandW = $clog2(Cands);
  localparam int unsigned ColW = $clog2(Cols);
  localparam int unsigned RecentDepth = 32;
  localparam int unsigned RecentW = $clog2(RecentDepth);
  localparam int unsigned ProbeShift = 3;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned RetryIndexW = $clog2(RetryDepth);
  localparam int unsigned SentDepth = 8;
  localparam int unsigned SentW = $clog2(SentDepth);

  typedef logic [Cands-1:0] mask_t;
  typedef logic [QUAD_SEQ_W-1:0] seq_t;

  typedef struct packed {
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } tile_t;

  typedef struct packed {
    logic [OUT_Y_W-1:0] y;
    logic [PROBE_W-1:0] k;
  } probe_t;

  typedef struct packed {
    tile_t  tile;
    probe_t probe;
  } request_t;

  typedef struct packed {
    tile_t  tile;
    probe_t probe;
    logic   retry;
    logic   stale;
  } sent_t;

  typedef struct packed {
    tile_t  tile;
    probe_t probe;
    seq_t   pin;
  } retry_t;

  // Demand has reached a probe once D is at or beyond its first pixel
  function automatic logic reached(probe_t probe, logic [OUT_Y_W-1:0] line, logic [OUT_X_W-1:0] x);
    logic [OUT_X_W-1:0] start;
    start = '0;
    start[ProbeShift+:PROBE_W] = probe.k;
    return (probe.y < line) || ((probe.y == line) && (start <= x));
  endfunction

  probe_t                     t_probe;
  logic                       walk_accept;
  tile_t                      pick_tile;
  request_t [ QueueDepth-1:0] queue;
  logic     [ QueueDepth-1:0] queue_valid;
  tile_t    [RecentDepth-1:0] recent;
  logic     [RecentDepth-1:0] recent_valid;
  logic     [    RecentW-1:0] recent_ptr;

  assign t_probe = '{y: t_y, k: t_k};

  // ==========================================================================
  // Tile pick
  // ==========================================================================
  // The half offers its tiles from a two-entry queue and picks a new tile
  // only while its second entry is free at the start of the clock, so
  // tile_ready drives nothing but the port, the queue, the recent list, the
  // retry state and the counts.
  always_comb begin
    logic              found;
    logic  [CandW-1:0] index;
    mask_t             half_mask;
    for (int n = 0; n < Cands; n++) begin
      half_mask[n] = t_mask[n] && ((t_tx0[0] ^ 1'(n % Cols)) == half);
    end
    found = 1'b0;
    index = '0;
    for (int n = Cands - 1; n >= 0; n--) begin
      if (half_mask[n]) begin
        found = 1'b1;
        index = CandW'(n);
      end
    end
    pick = found && !queue_valid[QueueDepth-1];
    pick_tile.tx = t_tx0 + TILE_X_W'(index[ColW-1:0]);
    pick_tile.ty = t_ty0 + TILE_Y_W'(index[CandW-1:ColW]);
    pick_dup = 1'b0;
    for (int q = 0; q < QueueDepth; q++) begin
      if (queue_valid[q] && queue[q].tile == pick_tile) begin
        pick_dup = 1'b1;
      end
    end
    for (int e = 0; e < RecentDepth; e++) begin
      if (recent_valid[e] && recent[e] == pick_tile) begin
        pick_dup = 1'b1;
      end
    end
    taken = '0;
    if (pick) begin
      taken[index] = 1'b1;
    end
  end


  // ==========================================================================
  // Walk queue
  // ==========================================================================
  logic                      push;
  request_t [QueueDepth-1:0] queue_next;
  logic     [QueueDepth-1:0] valid_next;

  assign push = pick && !pick_dup;

  // Pop first, then the new tile goes to the first free entry
  always_comb begin
    queue_next = queue;
    valid_next = queue_valid;
    if (walk_accept) begin
      queue_next[0] = queue[1];
      valid_next    = {1'b0, queue_valid[1]};
    end
    if (push) begin
      if (valid_next[0]) begin
        queue_next[1] = '{tile: pick_tile, probe: t_probe};
        valid_next[1] = 1'b1;
      end else begin
        queue_next[0] = '{tile: pick_tile, probe: t_probe};
        valid_next[0] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_valid  <= '0;
      recent_valid <= '0;
      recent_ptr   <= '0;
    end else begin
      queue_valid <= valid_next;
      if (walk_accept) begin
        recent_valid[recent_ptr] <= 1'b1;
        recent_ptr               <= recent_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue <= queue_next;
    if (walk_accept) begin
      recent[recent_ptr] <= queue[0].tile;
    end
  end

  // ==========================================================================
  // Tile port
  // ==========================================================================
  // A retry takes the port only when no request is left on it at the end
  // of the clock, so it goes ahead of the walk's next request and never
  // displaces one already offered.
  logic     retry_on;
  tile_t    retry_tile;
  probe_t   retry_probe;
  logic     port_free;
  logic     retry_load;
  request_t retry_pick;

  // A request on the port stays offered after the frame ends, until it is
  // taken or an abort or flush clears the half. Retries load only in a
  // running frame.
  assign tile_valid   = !clear && (retry_on || queue_valid[0]);
  assign tile_tx      = retry_on ? retry_tile.tx : queue[0].tile.tx;
  assign tile_ty      = retry_on ? retry_tile.ty : queue[0].tile.ty;
  assign accept       = tile_valid && tile_ready;
  assign walk_accept  = accept && !retry_on;
  assign retry_accept = accept && retry_on;
  assign port_free    = !tile_valid || accept;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      retry_on <= 1'b0;
    end else if (retry_load) begin
      retry_on <= 1'b1;
    end else if (retry_accept) begin
      retry_on <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (retry_load) begin
      retry_tile  <= retry_pick.tile;
      retry_probe <= retry_pick.probe;
    end
  end

  assign offer_retry = retry_on;
  assign offer_y     = retry_on ? retry_probe.y : queue[0].probe.y;
  assign offer_k     = retry_on ? retry_probe.k : queue[0].probe.k;

  // ==========================================================================
  // Accepted lookups
  // ==========================================================================
  // The directory reports drops in the order in which it accepted the
  // lookups and within the last SentDepth of them, so a report belongs to
  // the oldest remembered lookup of its tile, and every older one has
  // completed without a drop. Entry 0 is the newest.
  sent_t [SentDepth-1:0] sent;
  logic  [SentDepth-1:0] sent_valid;
  logic  [SentDepth-1:0] sent_match;
  logic  [SentDepth-1:0] sent_keep;
  logic  [    SentW-1:0] match_index;
  logic                  report_valid;
  tile_t                 report_tile;
  seq_t                  report_pin;
  logic                  report_hit;
  sent_t                 report_sent;
  sent_t                 accepted;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= tile_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_drop) begin
      report_tile <= '{tx: drop_tx, ty: drop_ty};
      report_pin  <= drop_seq;
    end
  end

  always_comb begin
    match_index = '0;
    for (int e = 0; e < SentDepth; e++) begin
      sent_match[e] = report_valid && sent_valid[e] && (sent[e].tile == report_tile);
      if (sent_match[e]) begin
        match_index = SentW'(e);
      end
    end
    report_hit  = sent_match != '0;
    report_sent = sent[match_index];
    sent_keep   = sent_valid;
    if (report_hit) begin
      sent_keep = sent_valid & ((SentDepth'(1) << match_index) - 1'b1);
    end
  end

  // A lookup taken while the walk moves is already stale
  always_comb begin
    if (retry_on) begin
      accepted = '{tile: retry_tile, probe: retry_probe, retry: 1'b1, stale: walk_moved};
    end else begin
      accepted = '{tile: queue[0].tile, probe: queue[0].probe, retry: 1'b0, stale: walk_moved};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sent_valid <= '0;
    end else if (accept) begin
      sent_valid <= {sent_keep[SentDepth-2:0], 1'b1};
    end else begin
      sent_valid <= sent_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      sent[0] <= accepted;
      for (int e = 1; e < SentDepth; e++) begin
        sent[e]       <= sent[e-1];
        sent[e].stale <= sent[e-1].stale || walk_moved;
      end
    end else if (walk_moved) begin
      for (int e = 0; e < SentDepth; e++) begin
        sent[e].stale <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Retry buffer
  // ==========================================================================
  // Entry 0 is the oldest. Entries that demand has reached and the one
  // moved to the port leave, the rest close up, and an accepted report is
  // then appended behind them.
  retry_t [ RetryDepth-1:0] retry;
  retry_t [ RetryDepth-1:0] retry_next;
  logic   [RetryCountW-1:0] retry_count;
  logic   [RetryCountW-1:0] count_next;
  logic   [ RetryDepth-1:0] retry_valid;
  logic   [ RetryDepth-1:0] retry_gone;
  logic   [ RetryDepth-1:0] retry_due;
  logic   [ RetryDepth-1:0] retry_sel;
  logic                     report_reached;
  logic                     insert;

  assign report_reached = reached(report_sent.probe, reach_line, reach_x);
  assign insert = report_hit && !report_sent.retry && !report_sent.stale && !report_reached
      && !walk_moved && !clear;

  always_comb begin
    for (int e = 0; e < RetryDepth; e++) begin
      retry_valid[e] = RetryCountW'(e) < retry_count;
      retry_gone[e]  = retry_valid[e] && reached(retry[e].probe, reach_line, reach_x);
      retry_due[e]   = retry_valid[e] && !retry_gone[e] && (retired > retry[e].pin);
    end
    retry_sel  = retry_due & ~(retry_due - 1'b1);
    retry_load = live && !walk_moved && port_free && (retry_due != '0);
    retry_pick = '0;
    for (int e = 0; e < RetryDepth; e++) begin
      if (retry_sel[e]) begin
        retry_pick = '{tile: retry[e].tile, probe: retry[e].probe};
      end
    end

    retry_next = retry;
    count_next = '0;
    for (int e = 0; e < RetryDepth; e++) begin
      if (retry_valid[e] && !retry_gone[e] && !(retry_load && retry_sel[e])) begin
        retry_next[RetryIndexW'(count_next)] = retry[e];
        count_next = count_next + 1'b1;
      end
    end

    retry_lost = 1'b0;
    if (insert) begin
      if (count_next == RetryCountW'(RetryDepth)) begin
        retry_lost = 1'b1;
        for (int e = 0; e < RetryDepth - 1; e++) begin
          retry_next[e] = retry_next[e+1];
        end
        count_next = count_next - 1'b1;
      end
      retry_next[RetryIndexW'(count_next)] = '{
          tile: report_sent.tile,
          probe: report_sent.probe,
          pin: report_pin
      };
      count_next = count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || walk_moved) begin
      retry_count <= '0;
    end else begin
      retry_count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    retry <= retry_next;
  end

  assign retry_fill = retry_count;

endmodule
