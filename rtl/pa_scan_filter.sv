// ============================================================================
// pa_scan_filter.sv : prefetch line, sector and tile filters with counts
// ============================================================================

module pa_scan_filter
  import pa_pkg::*;
#(
    localparam int unsigned Cands = 64
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,
    input  logic                               in_valid,
    output logic                               in_ready,
    input  logic [    TILE_X_W-1:0]            in_tx0,
    input  logic [    TILE_X_W-1:0]            in_tx1,
    input  logic [    TILE_Y_W-1:0]            in_ty0,
    input  logic [    TILE_Y_W-1:0]            in_ty1,
    input  logic                               in_prev_valid,
    input  logic [    TILE_X_W-1:0]            in_ptx0,
    input  logic [    TILE_X_W-1:0]            in_ptx1,
    input  logic [    TILE_Y_W-1:0]            in_pty0,
    input  logic [    TILE_Y_W-1:0]            in_pty1,
    input  logic [     OUT_Y_W-1:0]            in_y,
    input  logic [     PROBE_W-1:0]            in_k,
    output logic                               hdr_valid,
    input  logic                               hdr_ready,
    output logic [    TILE_X_W-1:0]            hdr_tx,
    output logic [    TILE_Y_W-1:0]            hdr_ty,
    output logic [    TILE_X_W-1:0]            t_tx0,
    output logic [    TILE_Y_W-1:0]            t_ty0,
    output logic [       Cands-1:0]            t_mask,
    output logic [     OUT_Y_W-1:0]            t_y,
    output logic [     PROBE_W-1:0]            t_k,
    input  logic [CACHE_HALVES-1:0][Cands-1:0] taken,
    input  logic [CACHE_HALVES-1:0]            pick,
    input  logic [CACHE_HALVES-1:0]            pick_dup,
    input  logic [CACHE_HALVES-1:0]            accept,
    input  logic [CACHE_HALVES-1:0]            retry_accept,
    input  logic [CACHE_HALVES-1:0]            retry_lost,
    output logic [   CNT_INC_W-1:0]            cnt_pf_lookup,
    output logic [   CNT_INC_W-1:0]            cnt_pf_duplicate,
    output logic [   CNT_INC_W-1:0]            cnt_pf_retry,
    output logic [   CNT_INC_W-1:0]            cnt_pf_retry_lost
);

  localparam int unsigned Cols = 8;
  localparam int unsigned Rows = 8;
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
    logic [OUT_Y_W-1:0] y;
    logic [PROBE_W-1:0] k;
  } probe_t;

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

  // A waiting request stays offered after the frame ends, until the header
  // cache takes it or an abort or flush clears the stage.
  assign hdr_valid = s_valid && (pending != '0) && !clear;
  assign hdr_tx    = {quad_sector[pend_sel].col, {SecColShift{1'b0}}};
  assign hdr_ty    = {quad_sector[pend_sel].row, {SecRowShift{1'b0}}};
  assign hdr_fire  = hdr_valid && hdr_ready;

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
  // The halves take tiles from this mask, each from its own columns.
  mask_t  t_taken;
  probe_t t_probe;

  always_comb begin
    t_taken = '0;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      t_taken = t_taken | taken[h];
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

  // The origin is reset although the mask qualifies it, because its column
  // parity selects the candidates of each half, and the mapped netlist lets
  // an unknown parity through an empty mask.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_tx0 <= '0;
      t_ty0 <= '0;
    end else if (s_move) begin
      t_tx0 <= s_tx0;
      t_ty0 <= s_ty0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_move) begin
      t_probe <= s_probe;
    end
  end

  assign t_y = t_probe.y;
  assign t_k = t_probe.k;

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
