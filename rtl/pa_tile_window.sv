// ============================================================================
// pa_tile_window.sv : channel windows, taps and tile requests of quads
// ============================================================================

module pa_tile_window
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           pa_frame_if.unit                 frame,
    input  logic            [SRC_DIM_W-1:0] src_width,
    input  logic            [SRC_DIM_W-1:0] src_height,
    input  logic                            border_mode,
           pa_quad_if.dst                   quad_in,
           pa_pass_if.src                   pass_out,
    output logic                            busy
);

  localparam int unsigned TileIdxW = TEXEL_W - PHASE_W;

  typedef struct packed {
    texel_idx_t [1:0]    col;
    texel_idx_t [1:0]    row;
    logic [1:0]          col_out;
    logic [1:0]          row_out;
    logic [SUBPIX_W-1:0] fx;
    logic [SUBPIX_W-1:0] fy;
    logic                part;
  } footprint_t;

  typedef struct packed {
    texel_idx_t col_min;
    texel_idx_t col_max;
    texel_idx_t row_min;
    texel_idx_t row_max;
    logic       any;
  } bounds_t;

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [OUT_Y_W-1:0]     line;
    logic [OUT_QX_W-1:0]    qx;
    logic                   sof;
    logic                   eol;
    logic [QUAD_PIX-1:0]    oor;
    seq_t                   seq;
  } quad_info_t;

  logic discard;

  assign discard = frame.flush || frame.abort;

  // ==========================================================================
  // Footprints
  // ==========================================================================
  texel_idx_t src_w;
  texel_idx_t src_h;

  assign src_w = texel_idx_t'(src_width);
  assign src_h = texel_idx_t'(src_height);

  function automatic texel_idx_t clamp_index(texel_idx_t index, texel_idx_t size);
    if (index < 0) begin
      return '0;
    end else if (index >= size) begin
      return size - 1'b1;
    end
    return index;
  endfunction

  function automatic footprint_t make_footprint(coord_t coord, logic oor, logic border,
                                                texel_idx_t width, texel_idx_t height);
    footprint_t foot;
    texel_idx_t [1:0] col;
    texel_idx_t [1:0] row;
    col[0]  = texel_idx_t'(coord.u >>> SUBPIX_W);
    row[0]  = texel_idx_t'(coord.v >>> SUBPIX_W);
    col[1]  = col[0] + 1'b1;
    row[1]  = row[0] + 1'b1;
    foot.fx = coord.u[SUBPIX_W-1:0];
    foot.fy = coord.v[SUBPIX_W-1:0];
    for (int k = 0; k < 2; k++) begin
      if (border == BORDER_COLOR) begin
        foot.col[k]     = col[k];
        foot.row[k]     = row[k];
        foot.col_out[k] = (col[k] < 0) || (col[k] >= width);
        foot.row_out[k] = (row[k] < 0) || (row[k] >= height);
      end else begin
        foot.col[k]     = clamp_index(col[k], width);
        foot.row[k]     = clamp_index(row[k], height);
        foot.col_out[k] = 1'b0;
        foot.row_out[k] = 1'b0;
      end
    end
    // A footprint wholly outside the image reads no tile
    foot.part = !oor && !(&foot.col_out) && !(&foot.row_out);
    return foot;
  endfunction

  logic                                  fp_valid;
  logic                                  fp_ready;
  quad_info_t                            fp_info;
  footprint_t [QUAD_PIX-1:0][NUM_CH-1:0] fp;
  seq_t                                  next_seq;

  assign quad_in.ready = rst_n && !discard && (!fp_valid || fp_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      fp_valid <= 1'b0;
    end else if (quad_in.ready) begin
      fp_valid <= quad_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      next_seq <= '0;
    end else if (quad_in.valid && quad_in.ready) begin
      next_seq <= next_seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (quad_in.valid && quad_in.ready) begin
      fp_info <= '{
          frame: quad_in.data.frame,
          line: quad_in.data.line,
          qx: quad_in.data.qx,
          sof: quad_in.data.sof,
          eol: quad_in.data.eol,
          oor: quad_in.data.oor,
          seq: next_seq
      };
      for (int p = 0; p < QUAD_PIX; p++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          fp[p][c] <= make_footprint(quad_in.data.coord[p][c], quad_in.data.oor[p], border_mode,
                                     src_w, src_h);
        end
      end
    end
  end

  // ==========================================================================
  // Quad bounds
  // ==========================================================================
  function automatic bounds_t pixel_bounds(texel_idx_t [1:0] col, texel_idx_t [1:0] row,
                                           logic part);
    bounds_t b;
    b.col_min = col[0];
    b.col_max = col[1];
    b.row_min = row[0];
    b.row_max = row[1];
    b.any     = part;
    return b;
  endfunction

  function automatic bounds_t merge_bounds(bounds_t a, bounds_t b);
    bounds_t m;
    if (!a.any) begin
      return b;
    end else if (!b.any) begin
      return a;
    end
    m.col_min = (b.col_min < a.col_min) ? b.col_min : a.col_min;
    m.col_max = (b.col_max > a.col_max) ? b.col_max : a.col_max;
    m.row_min = (b.row_min < a.row_min) ? b.row_min : a.row_min;
    m.row_max = (b.row_max > a.row_max) ? b.row_max : a.row_max;
    m.any     = 1'b1;
    return m;
  endfunction

  logic                                  bd_valid;
  logic                                  bd_ready;
  quad_info_t                            bd_info;
  footprint_t [QUAD_PIX-1:0][NUM_CH-1:0] bd_fp;
  bounds_t    [  NUM_CH-1:0]             bd_bounds;
  logic                                  bd_split;
  bounds_t    [  NUM_CH-1:0]             quad_bounds;
  logic                                  quad_split;

  always_comb begin
    quad_split = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      bounds_t low;
      bounds_t high;
      texel_idx_t col_span;
      texel_idx_t row_span;
      low = merge_bounds(
        pixel_bounds(
          fp[0][c].col, fp[0][c].row, fp[0][c].part
        ),
        pixel_bounds(
          fp[1][c].col, fp[1][c].row, fp[1][c].part)
      );
      high = merge_bounds(
        pixel_bounds(
          fp[2][c].col, fp[2][c].row, fp[2][c].part
        ),
        pixel_bounds(
          fp[3][c].col, fp[3][c].row, fp[3][c].part)
      );
      quad_bounds[c] = merge_bounds(low, high);
      col_span = quad_bounds[c].col_max - quad_bounds[c].col_min;
      row_span = quad_bounds[c].row_max - quad_bounds[c].row_min;
      if (quad_bounds[c].any
          && ((col_span >= texel_idx_t'(WIN_COLS)) || (row_span >= texel_idx_t'(WIN_ROWS)))) begin
        quad_split = 1'b1;
      end
    end
  end

  assign fp_ready = bd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      bd_valid <= 1'b0;
    end else if (bd_ready) begin
      bd_valid <= fp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fp_valid && fp_ready) begin
      bd_info   <= fp_info;
      bd_fp     <= fp;
      bd_bounds <= quad_bounds;
      bd_split  <= quad_split;
    end
  end

  // ==========================================================================
  // Pass build
  // ==========================================================================
  // A quad whose window does not fit 8 x 4 in some channel is taken one
  // pixel per pass. Every pass carries the quad's sequence number.
  logic  [1:0] pass_index;
  logic        pass_last;
  pass_t       pass;

  assign pass_last = !bd_split || (pass_index == 2'(QUAD_PIX - 1));

  always_comb begin
    texel_idx_t tile_cols;
    texel_idx_t tile_rows;
    tile_cols            = src_w >>> PHASE_W;
    tile_rows            = src_h >>> PHASE_W;

    pass.seq             = bd_info.seq;
    pass.rec.frame       = bd_info.frame;
    pass.rec.line        = bd_info.line;
    pass.rec.qx          = bd_info.qx;
    pass.rec.sof         = bd_info.sof;
    pass.rec.eol         = bd_info.eol;
    pass.rec.oor         = bd_info.oor;
    pass.rec.mask        = bd_split ? (QUAD_PIX'(1) << pass_index) : '1;
    pass.rec.last        = pass_last;
    pass.rec.wait_ticket = 1'b0;
    pass.rec.ticket      = '0;

    for (int c = 0; c < NUM_CH; c++) begin
      bounds_t b;
      logic signed [TileIdxW-1:0] tile_col;
      logic signed [TileIdxW-1:0] tile_row;
      logic signed [TileIdxW-1:0] tile_col_max;
      logic signed [TileIdxW-1:0] tile_row_max;
      logic [1:0][1:0] need;

      b = bd_split ? pixel_bounds(bd_fp[pass_index][c].col, bd_fp[pass_index][c].row,
                                  bd_fp[pass_index][c].part) : bd_bounds[c];
      if (!b.any) begin
        b.col_min = '0;
        b.col_max = '0;
        b.row_min = '0;
        b.row_max = '0;
      end

      tile_col     = TileIdxW'(b.col_min >>> PHASE_W);
      tile_row     = TileIdxW'(b.row_min >>> PHASE_W);
      tile_col_max = TileIdxW'(b.col_max >>> PHASE_W);
      tile_row_max = TileIdxW'(b.row_max >>> PHASE_W);

      for (int r = 0; r < 2; r++) begin
        for (int k = 0; k < 2; k++) begin
          logic signed [TileIdxW-1:0] col_k;
          logic signed [TileIdxW-1:0] row_r;
          col_k = tile_col + TileIdxW'(k);
          row_r = tile_row + TileIdxW'(r);
          need[r][k] = b.any
              && ((k == 0) || (tile_col_max != tile_col))
              && ((r == 0) || (tile_row_max != tile_row))
              && (col_k >= 0) && (texel_idx_t'(col_k) < tile_cols)
              && (row_r >= 0) && (texel_idx_t'(row_r) < tile_rows);
        end
      end

      pass.rec.win[c].col_phase  = b.col_min[PHASE_W-1:0];
      pass.rec.win[c].col_parity = b.col_min[PHASE_W];
      pass.rec.win[c].row_phase  = b.row_min[PHASE_W-1:0];
      pass.rec.win[c].need       = need;
      pass.rec.win[c].addr       = '0;

      for (int h = 0; h < CACHE_HALVES; h++) begin
        logic column;
        column = (b.col_min[PHASE_W] != 1'(h));
        for (int r = 0; r < 2; r++) begin
          pass.reqs[h][c][r].need = need[r][column];
          pass.reqs[h][c][r].tx   = TILE_X_W'(tile_col + TileIdxW'(column));
          pass.reqs[h][c][r].ty   = TILE_Y_W'(tile_row + TileIdxW'(r));
        end
      end

      for (int p = 0; p < QUAD_PIX; p++) begin
        footprint_t f;
        f = bd_fp[p][c];
        if (f.part) begin
          pass.rec.tap[p][c].col      = WIN_COL_W'(f.col[0] - b.col_min);
          pass.rec.tap[p][c].col_step = f.col[1] != f.col[0];
          pass.rec.tap[p][c].row      = WIN_ROW_W'(f.row[0] - b.row_min);
          pass.rec.tap[p][c].row_step = f.row[1] != f.row[0];
          for (int t = 0; t < 4; t++) begin
            pass.rec.tap[p][c].outside[t] = f.col_out[t%2] || f.row_out[t/2];
          end
        end else begin
          pass.rec.tap[p][c].col      = '0;
          pass.rec.tap[p][c].col_step = 1'b0;
          pass.rec.tap[p][c].row      = '0;
          pass.rec.tap[p][c].row_step = 1'b0;
          pass.rec.tap[p][c].outside  = '1;
        end
        pass.rec.tap[p][c].fx = f.fx;
        pass.rec.tap[p][c].fy = f.fy;
      end
    end
  end

  // ==========================================================================
  // Pass output
  // ==========================================================================
  logic out_valid;
  logic out_take;

  assign out_take = bd_valid && (!out_valid || pass_out.ready);
  assign bd_ready = !bd_valid || (out_take && pass_last);

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      out_valid  <= 1'b0;
      pass_index <= '0;
    end else begin
      if (!out_valid || pass_out.ready) begin
        out_valid <= bd_valid;
      end
      if (out_take) begin
        pass_index <= pass_last ? '0 : pass_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      pass_out.data <= pass;
    end
  end

  assign pass_out.valid = out_valid;

  assign busy = fp_valid || bd_valid || out_valid;

endmodule
