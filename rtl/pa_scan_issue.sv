// ============================================================================
// pa_scan_issue.sv : prefetch filters, retries, header and tile requests
// ============================================================================

module pa_scan_issue
  import pa_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           live,
    input  logic                           walk_moved,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic          [  TILE_X_W-1:0] in_tx0,
    input  logic          [  TILE_X_W-1:0] in_tx1,
    input  logic          [  TILE_Y_W-1:0] in_ty0,
    input  logic          [  TILE_Y_W-1:0] in_ty1,
    input  logic                           in_prev_valid,
    input  logic          [  TILE_X_W-1:0] in_ptx0,
    input  logic          [  TILE_X_W-1:0] in_ptx1,
    input  logic          [  TILE_Y_W-1:0] in_pty0,
    input  logic          [  TILE_Y_W-1:0] in_pty1,
    input  logic          [   OUT_Y_W-1:0] in_y,
    input  logic          [   PROBE_W-1:0] in_k,
    input  logic          [   OUT_Y_W-1:0] reach_line,
    input  logic          [   OUT_X_W-1:0] reach_x,
    input  logic          [QUAD_SEQ_W-1:0] retired,
           pa_pref_if.gen                  pref,
    output logic          [ CNT_INC_W-1:0] cnt_pf_lookup,
    output logic          [ CNT_INC_W-1:0] cnt_pf_duplicate,
    output logic          [ CNT_INC_W-1:0] cnt_pf_retry,
    output logic          [ CNT_INC_W-1:0] cnt_pf_retry_lost
);

  localparam int unsigned Cols = 8;
  localparam int unsigned Rows = 8;
  localparam int unsigned Cands = Cols * Rows;
  localparam int unsigned CandW = $clog2(Cands);
  localparam int unsigned ColW = $clog2(Cols);
  localparam int unsigned RecentDepth = 32;
  localparam int unsigned RecentW = $clog2(RecentDepth);
  localparam int unsigned SectorDepth = 16;
  localparam int unsigned SectorPtrW = $clog2(SectorDepth);
  localparam int unsigned SecColShift = $clog2(HDR_BLOCK_COLS);
  localparam int unsigned SecRowShift = $clog2(HDR_BLOCK_ROWS);
  localparam int unsigned SecColW = TILE_X_W - SecColShift;
  localparam int unsigned SecRowW = TILE_Y_W - SecRowShift;
  localparam int unsigned BacklogW = 10;
  localparam int unsigned DupInW = $clog2(Cands + CACHE_HALVES + 1);
  localparam int unsigned IncMax = 2 ** CNT_INC_W - 1;
  localparam int unsigned SecSpanCols = 2;
  localparam int unsigned SecSpanRows = 3;
  localparam int unsigned Quads = SecSpanCols * SecSpanRows;
  localparam int unsigned QuadW = $clog2(Quads);
  localparam int unsigned ProbeShift = 3;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned RetryDepth = 4;
  localparam int unsigned RetryCountW = $clog2(RetryDepth + 1);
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

  typedef struct packed {
    logic [SecColW-1:0] col;
    logic [SecRowW-1:0] row;
  } sector_t;

  // Demand has reached a probe once D is at or beyond its first pixel
  function automatic logic reached(probe_t probe, logic [OUT_Y_W-1:0] line, logic [OUT_X_W-1:0] x);
    logic [OUT_X_W-1:0] start;
    start = '0;
    start[ProbeShift+:PROBE_W] = probe.k;
    return (probe.y < line) || ((probe.y == line) && (start <= x));
  endfunction

  // ==========================================================================
  // Candidate masks of the incoming probe
  // ==========================================================================
  mask_t in_box;
  mask_t in_prev;
  mask_t in_new;

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Cols; c++) begin
        logic [TILE_X_W-1:0] tx;
        logic [TILE_Y_W-1:0] ty;
        tx = in_tx0 + TILE_X_W'(c);
        ty = in_ty0 + TILE_Y_W'(r);
        in_box[r*Cols+c] = (TILE_X_W'(c) <= in_tx1 - in_tx0) && (TILE_Y_W'(r) <= in_ty1 - in_ty0);
        in_prev[r*Cols+c] = in_prev_valid && (tx >= in_ptx0) && (tx <= in_ptx1)
            && (ty >= in_pty0) && (ty <= in_pty1);
      end
    end
    in_new = in_box & ~in_prev;
  end

  // ==========================================================================
  // Sector stage
  // ==========================================================================
  logic                      s_valid;
  logic    [   TILE_X_W-1:0] s_tx0;
  logic    [   TILE_Y_W-1:0] s_ty0;
  mask_t                     s_mask;
  probe_t                    s_probe;
  logic                      s_load;
  logic                      s_move;
  logic                      t_free;
  sector_t                   cam        [SectorDepth];
  logic    [SectorDepth-1:0] cam_valid;
  logic    [ SectorPtrW-1:0] cam_ptr;
  logic    [      Quads-1:0] need;
  logic    [      Quads-1:0] known;
  sector_t                   quad_sector[      Quads];
  logic    [      Quads-1:0] pending;
  logic    [      QuadW-1:0] pend_sel;
  logic                      hdr_fire;

  // Part p q holds the tiles in sector row p and sector column q of the
  // box, counted from its first tile.
  always_comb begin
    need = '0;
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Cols; c++) begin
        int p;
        int q;
        p = (int'(s_ty0[SecRowShift-1:0]) + r) >> SecRowShift;
        q = (int'(s_tx0[SecColShift-1:0]) + c) >> SecColShift;
        if (s_mask[r*Cols+c]) begin
          need[p*SecSpanCols+q] = 1'b1;
        end
      end
    end
    for (int n = 0; n < Quads; n++) begin
      quad_sector[n].col = s_tx0[TILE_X_W-1:SecColShift] + SecColW'(n % SecSpanCols);
      quad_sector[n].row = s_ty0[TILE_Y_W-1:SecRowShift] + SecRowW'(n / SecSpanCols);
      known[n] = 1'b0;
      for (int e = 0; e < SectorDepth; e++) begin
        if (cam_valid[e] && cam[e] == quad_sector[n]) begin
          known[n] = 1'b1;
        end
      end
    end
    pending  = need & ~known;
    pend_sel = '0;
    for (int n = Quads - 1; n >= 0; n--) begin
      if (pending[n]) begin
        pend_sel = QuadW'(n);
      end
    end
  end

  assign pref.hdr_valid = s_valid && (pending != '0) && live;
  assign pref.hdr_tx    = {quad_sector[pend_sel].col, {SecColShift{1'b0}}};
  assign pref.hdr_ty    = {quad_sector[pend_sel].row, {SecRowShift{1'b0}}};
  assign hdr_fire       = pref.hdr_valid && pref.hdr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cam_valid <= '0;
      cam_ptr   <= '0;
    end else if (hdr_fire) begin
      cam[cam_ptr]       <= quad_sector[pend_sel];
      cam_valid[cam_ptr] <= 1'b1;
      cam_ptr            <= cam_ptr + 1'b1;
    end
  end

  assign s_move   = s_valid && (pending == '0) && t_free;
  assign in_ready = !s_valid || s_move;
  assign s_load   = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s_valid <= 1'b0;
    end else if (s_load) begin
      s_valid <= 1'b1;
    end else if (s_move) begin
      s_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_load) begin
      s_tx0   <= in_tx0;
      s_ty0   <= in_ty0;
      s_mask  <= in_new;
      s_probe <= '{y: in_y, k: in_k};
    end
  end

  // ==========================================================================
  // Tile stage
  // ==========================================================================
  // Each half offers its tiles from a two-entry queue and picks a new tile
  // only while its second entry is free at the start of the clock, so
  // tile_ready drives nothing but the port, the queue, the recent list, the
  // retry state and the counts.
  logic     [    TILE_X_W-1:0]                  t_tx0;
  logic     [    TILE_Y_W-1:0]                  t_ty0;
  mask_t                                        t_mask;
  mask_t                                        t_taken;
  probe_t                                       t_probe;
  logic     [CACHE_HALVES-1:0]                  accept;
  logic     [CACHE_HALVES-1:0]                  walk_accept;
  logic     [CACHE_HALVES-1:0]                  retry_accept;
  logic     [CACHE_HALVES-1:0]                  retry_lost;
  logic     [CACHE_HALVES-1:0]                  pick;
  logic     [CACHE_HALVES-1:0]                  pick_dup;
  tile_t    [CACHE_HALVES-1:0]                  pick_tile;
  request_t [CACHE_HALVES-1:0][ QueueDepth-1:0] queue;
  logic     [CACHE_HALVES-1:0][ QueueDepth-1:0] queue_valid;
  tile_t    [CACHE_HALVES-1:0][RecentDepth-1:0] recent;
  logic     [CACHE_HALVES-1:0][RecentDepth-1:0] recent_valid;
  logic     [CACHE_HALVES-1:0][    RecentW-1:0] recent_ptr;

  // Port and buffer state read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic     [CACHE_HALVES-1:0]                  offer_retry;
  logic     [CACHE_HALVES-1:0][    OUT_Y_W-1:0] offer_y;
  logic     [CACHE_HALVES-1:0][    PROBE_W-1:0] offer_k;
  logic     [CACHE_HALVES-1:0][RetryCountW-1:0] retry_fill;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    t_taken = '0;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      logic              found;
      logic  [CandW-1:0] index;
      mask_t             half_mask;
      for (int n = 0; n < Cands; n++) begin
        half_mask[n] = t_mask[n] && ((t_tx0[0] ^ 1'(n % Cols)) == 1'(h));
      end
      found = 1'b0;
      index = '0;
      for (int n = Cands - 1; n >= 0; n--) begin
        if (half_mask[n]) begin
          found = 1'b1;
          index = CandW'(n);
        end
      end
      pick[h] = found && !queue_valid[h][QueueDepth-1];
      pick_tile[h].tx = t_tx0 + TILE_X_W'(index[ColW-1:0]);
      pick_tile[h].ty = t_ty0 + TILE_Y_W'(index[CandW-1:ColW]);
      pick_dup[h] = 1'b0;
      for (int q = 0; q < QueueDepth; q++) begin
        if (queue_valid[h][q] && queue[h][q].tile == pick_tile[h]) begin
          pick_dup[h] = 1'b1;
        end
      end
      for (int e = 0; e < RecentDepth; e++) begin
        if (recent_valid[h][e] && recent[h][e] == pick_tile[h]) begin
          pick_dup[h] = 1'b1;
        end
      end
      if (pick[h]) begin
        t_taken[index] = 1'b1;
      end
    end
  end

  assign t_free = (t_mask & ~t_taken) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      t_mask <= '0;
    end else if (s_move) begin
      t_mask <= s_mask;
    end else begin
      t_mask <= t_mask & ~t_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (s_move) begin
      t_tx0   <= s_tx0;
      t_ty0   <= s_ty0;
      t_probe <= s_probe;
    end
  end

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half

    // ========================================================================
    // Walk queue
    // ========================================================================
    logic                      push;
    request_t [QueueDepth-1:0] queue_next;
    logic     [QueueDepth-1:0] valid_next;

    assign push = pick[h] && !pick_dup[h];

    // Pop first, then the new tile goes to the first free entry
    always_comb begin
      queue_next = queue[h];
      valid_next = queue_valid[h];
      if (walk_accept[h]) begin
        queue_next[0] = queue[h][1];
        valid_next    = {1'b0, queue_valid[h][1]};
      end
      if (push) begin
        if (valid_next[0]) begin
          queue_next[1] = '{tile: pick_tile[h], probe: t_probe};
          valid_next[1] = 1'b1;
        end else begin
          queue_next[0] = '{tile: pick_tile[h], probe: t_probe};
          valid_next[0] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        queue_valid[h]  <= '0;
        recent_valid[h] <= '0;
        recent_ptr[h]   <= '0;
      end else begin
        queue_valid[h] <= valid_next;
        if (walk_accept[h]) begin
          recent_valid[h][recent_ptr[h]] <= 1'b1;
          recent_ptr[h]                  <= recent_ptr[h] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      queue[h] <= queue_next;
      if (walk_accept[h]) begin
        recent[h][recent_ptr[h]] <= queue[h][0].tile;
      end
    end

    // ========================================================================
    // Tile port
    // ========================================================================
    // A retry takes the port only when no request is left on it at the end
    // of the clock, so it goes ahead of the walk's next request and never
    // displaces one already offered.
    logic     retry_on;
    tile_t    retry_tile;
    probe_t   retry_probe;
    logic     port_free;
    logic     retry_load;
    request_t retry_pick;

    assign pref.tile_valid[h] = live && (retry_on || queue_valid[h][0]);
    assign pref.tile_tx[h]    = retry_on ? retry_tile.tx : queue[h][0].tile.tx;
    assign pref.tile_ty[h]    = retry_on ? retry_tile.ty : queue[h][0].tile.ty;
    assign accept[h]          = pref.tile_valid[h] && pref.tile_ready[h];
    assign walk_accept[h]     = accept[h] && !retry_on;
    assign retry_accept[h]    = accept[h] && retry_on;
    assign port_free          = !pref.tile_valid[h] || accept[h];

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        retry_on <= 1'b0;
      end else if (retry_load) begin
        retry_on <= 1'b1;
      end else if (retry_accept[h]) begin
        retry_on <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (retry_load) begin
        retry_tile  <= retry_pick.tile;
        retry_probe <= retry_pick.probe;
      end
    end

    assign offer_retry[h] = retry_on;
    assign offer_y[h]     = retry_on ? retry_probe.y : queue[h][0].probe.y;
    assign offer_k[h]     = retry_on ? retry_probe.k : queue[h][0].probe.k;

    // ========================================================================
    // Accepted lookups
    // ========================================================================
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
        report_valid <= pref.tile_drop[h];
      end
    end

    always_ff @(posedge clk) begin
      if (pref.tile_drop[h]) begin
        report_tile <= '{tx: pref.drop_tx[h], ty: pref.drop_ty[h]};
        report_pin  <= pref.drop_seq[h];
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
        accepted = '{
            tile: queue[h][0].tile,
            probe: queue[h][0].probe,
            retry: 1'b0,
            stale: walk_moved
        };
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        sent_valid <= '0;
      end else if (accept[h]) begin
        sent_valid <= {sent_keep[SentDepth-2:0], 1'b1};
      end else begin
        sent_valid <= sent_keep;
      end
    end

    always_ff @(posedge clk) begin
      if (accept[h]) begin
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

    // ========================================================================
    // Retry buffer
    // ========================================================================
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

      retry_lost[h] = 1'b0;
      if (insert) begin
        if (count_next == RetryCountW'(RetryDepth)) begin
          retry_lost[h] = 1'b1;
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

    assign retry_fill[h] = retry_count;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // The line filter drops the overlap of the probe's box with the previous
  // line's box, so its count is the area of that rectangle. Drops are
  // registered before they are summed and then paced out through a backlog,
  // because a counter takes at most 15 events a clock.
  localparam int unsigned SpanW = $clog2(Cols + 1);
  localparam int unsigned AreaW = $clog2(Cands + 1);

  typedef logic signed [TILE_X_W+1:0] span_x_t;
  typedef logic signed [TILE_Y_W+1:0] span_y_t;

  logic [SpanW-1:0] overlap_cols;
  logic [SpanW-1:0] overlap_rows;
  logic [AreaW-1:0] line_dups;
  logic [CACHE_HALVES-1:0] pick_dups;
  logic [DupInW-1:0] dup_in;
  logic [BacklogW-1:0] backlog;
  logic [BacklogW-1:0] backlog_sum;
  logic [BacklogW-1:0] dup_out;

  always_comb begin
    logic    [TILE_X_W-1:0] left;
    logic    [TILE_X_W-1:0] right;
    logic    [TILE_Y_W-1:0] top;
    logic    [TILE_Y_W-1:0] bottom;
    span_x_t                cols;
    span_y_t                rows;
    left         = (in_tx0 > in_ptx0) ? in_tx0 : in_ptx0;
    right        = (in_tx1 < in_ptx1) ? in_tx1 : in_ptx1;
    top          = (in_ty0 > in_pty0) ? in_ty0 : in_pty0;
    bottom       = (in_ty1 < in_pty1) ? in_ty1 : in_pty1;
    cols         = span_x_t'({2'b00, right}) - span_x_t'({2'b00, left}) + span_x_t'(1);
    rows         = span_y_t'({2'b00, bottom}) - span_y_t'({2'b00, top}) + span_y_t'(1);
    overlap_cols = (cols <= 0) ? '0 : SpanW'(cols);
    overlap_rows = (rows <= 0) ? '0 : SpanW'(rows);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_dups <= '0;
      pick_dups <= '0;
    end else begin
      line_dups <= (s_load && in_prev_valid) ? AreaW'(overlap_cols * overlap_rows) : '0;
      pick_dups <= pick & pick_dup;
    end
  end

  always_comb begin
    dup_in = line_dups;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      dup_in = dup_in + DupInW'(pick_dups[h]);
    end
    backlog_sum = backlog + BacklogW'(dup_in);
    dup_out = (backlog_sum > BacklogW'(IncMax)) ? BacklogW'(IncMax) : backlog_sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog           <= '0;
      cnt_pf_duplicate  <= '0;
      cnt_pf_lookup     <= '0;
      cnt_pf_retry      <= '0;
      cnt_pf_retry_lost <= '0;
    end else begin
      backlog           <= backlog_sum - dup_out;
      cnt_pf_duplicate  <= CNT_INC_W'(dup_out);
      cnt_pf_lookup     <= CNT_INC_W'(accept[0]) + CNT_INC_W'(accept[1]);
      cnt_pf_retry      <= CNT_INC_W'(retry_accept[0]) + CNT_INC_W'(retry_accept[1]);
      cnt_pf_retry_lost <= CNT_INC_W'(retry_lost[0]) + CNT_INC_W'(retry_lost[1]);
    end
  end

endmodule
