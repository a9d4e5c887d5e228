// ============================================================================
// pa_scan_issue.sv : prefetch filters, header and tile requests
// ============================================================================

module pa_scan_issue
  import pa_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          live,
    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic          [ TILE_X_W-1:0] in_tx0,
    input  logic          [ TILE_X_W-1:0] in_tx1,
    input  logic          [ TILE_Y_W-1:0] in_ty0,
    input  logic          [ TILE_Y_W-1:0] in_ty1,
    input  logic                          in_prev_valid,
    input  logic          [ TILE_X_W-1:0] in_ptx0,
    input  logic          [ TILE_X_W-1:0] in_ptx1,
    input  logic          [ TILE_Y_W-1:0] in_pty0,
    input  logic          [ TILE_Y_W-1:0] in_pty1,
           pa_pref_if.gen                 pref,
    output logic          [CNT_INC_W-1:0] cnt_pf_lookup,
    output logic          [CNT_INC_W-1:0] cnt_pf_duplicate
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

  typedef logic [Cands-1:0] mask_t;

  typedef struct packed {
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } tile_t;

  typedef struct packed {
    logic [SecColW-1:0] col;
    logic [SecRowW-1:0] row;
  } sector_t;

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
      s_tx0  <= in_tx0;
      s_ty0  <= in_ty0;
      s_mask <= in_new;
    end
  end

  // ==========================================================================
  // Tile stage
  // ==========================================================================
  // Each half offers its tiles from a two-entry queue and picks a new tile
  // only while its second entry is free at the start of the clock, so
  // tile_ready drives nothing but the queue, the recent list and the count.
  localparam int unsigned QueueDepth = 2;

  logic  [    TILE_X_W-1:0]                  t_tx0;
  logic  [    TILE_Y_W-1:0]                  t_ty0;
  mask_t                                     t_mask;
  mask_t                                     t_taken;
  logic  [CACHE_HALVES-1:0]                  accept;
  logic  [CACHE_HALVES-1:0]                  pick;
  logic  [CACHE_HALVES-1:0]                  pick_dup;
  tile_t [CACHE_HALVES-1:0]                  pick_tile;
  tile_t [CACHE_HALVES-1:0][ QueueDepth-1:0] queue;
  logic  [CACHE_HALVES-1:0][ QueueDepth-1:0] queue_valid;
  tile_t [CACHE_HALVES-1:0][RecentDepth-1:0] recent;
  logic  [CACHE_HALVES-1:0][RecentDepth-1:0] recent_valid;
  logic  [CACHE_HALVES-1:0][    RecentW-1:0] recent_ptr;

  always_comb begin
    t_taken = '0;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      logic              found;
      logic  [CandW-1:0] index;
      mask_t             half_mask;
      accept[h] = queue_valid[h][0] && pref.tile_ready[h] && live;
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
        if (queue_valid[h][q] && queue[h][q] == pick_tile[h]) begin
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
      t_tx0 <= s_tx0;
      t_ty0 <= s_ty0;
    end
  end

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    logic                   push;
    tile_t [QueueDepth-1:0] queue_next;
    logic  [QueueDepth-1:0] valid_next;

    assign push = pick[h] && !pick_dup[h];

    // Pop first, then the new tile goes to the first free entry
    always_comb begin
      queue_next = queue[h];
      valid_next = queue_valid[h];
      if (accept[h]) begin
        queue_next[0] = queue[h][1];
        valid_next    = {1'b0, queue_valid[h][1]};
      end
      if (push) begin
        if (valid_next[0]) begin
          queue_next[1] = pick_tile[h];
          valid_next[1] = 1'b1;
        end else begin
          queue_next[0] = pick_tile[h];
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
        if (accept[h]) begin
          recent_valid[h][recent_ptr[h]] <= 1'b1;
          recent_ptr[h]                  <= recent_ptr[h] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      queue[h] <= queue_next;
      if (accept[h]) begin
        recent[h][recent_ptr[h]] <= queue[h][0];
      end
    end

    assign pref.tile_valid[h] = queue_valid[h][0] && live;
    assign pref.tile_tx[h]    = queue[h][0].tx;
    assign pref.tile_ty[h]    = queue[h][0].ty;
  end

  // The generator does not offer dropped prefetches again.
  // verilator lint_off UNUSEDSIGNAL
  logic drop_unused;
  assign drop_unused = ^{pref.tile_drop, pref.drop_tx, pref.drop_ty};
  // verilator lint_on UNUSEDSIGNAL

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
      backlog          <= '0;
      cnt_pf_duplicate <= '0;
      cnt_pf_lookup    <= '0;
    end else begin
      backlog          <= backlog_sum - dup_out;
      cnt_pf_duplicate <= CNT_INC_W'(dup_out);
      cnt_pf_lookup    <= CNT_INC_W'(accept[0]) + CNT_INC_W'(accept[1]);
    end
  end

endmodule
