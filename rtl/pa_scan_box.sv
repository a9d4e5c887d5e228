// ============================================================================
// pa_scan_box.sv : coarse source box of one prefetch probe
// ============================================================================

module pa_scan_box
  import pa_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        mesh_on,
    input  logic        [SRC_DIM_W-1:0] src_w,
    input  logic        [SRC_DIM_W-1:0] src_h,
    input  logic                        border_mode,
    input  logic                        in_valid,
    input  logic                        in_probe,
    input  logic                        in_read,
    input  logic                        in_run_start,
    input  logic                        in_span2,
    input  logic                        in_skip,
    input  logic                        in_prev_ok,
    input  logic        [  PROBE_W-1:0] in_k,
    input  logic        [  OUT_X_W-1:0] in_x,
    input  logic        [  OUT_Y_W-1:0] in_y,
    input  homography_t                 in_hom,
    input  mesh_vert_t                  mesh_top,
    input  mesh_vert_t                  mesh_bottom,
    output logic                        out_valid,
    output logic                        out_empty,
    output logic        [ TILE_X_W-1:0] out_tx0,
    output logic        [ TILE_X_W-1:0] out_tx1,
    output logic        [ TILE_Y_W-1:0] out_ty0,
    output logic        [ TILE_Y_W-1:0] out_ty1,
    output logic                        out_prev_valid,
    output logic        [ TILE_X_W-1:0] out_ptx0,
    output logic        [ TILE_X_W-1:0] out_ptx1,
    output logic        [ TILE_Y_W-1:0] out_pty0,
    output logic        [ TILE_Y_W-1:0] out_pty1,
    output logic        [  OUT_Y_W-1:0] out_y,
    output logic        [  PROBE_W-1:0] out_k
);

  // ==========================================================================
  // Stages
  // ==========================================================================
  localparam int unsigned StageEnd = 5;
  localparam int unsigned RecipLat = 7;
  localparam int unsigned StageRecip = StageEnd + RecipLat;
  localparam int unsigned StageShift = StageRecip + 1;
  localparam int unsigned StageMul = StageShift + 1;
  localparam int unsigned StageSpan = StageMul + 1;
  localparam int unsigned StageMesh = StageSpan + 1;
  localparam int unsigned StageTile = StageMesh + 1;
  localparam int unsigned StageOut = StageTile + 1;
  localparam int unsigned StageBound = 4;

  localparam int unsigned PosW = 25;
  localparam int unsigned SumW = 27;
  localparam int unsigned TexW = 21;
  localparam int unsigned ScaledW = 21;
  localparam int unsigned RecipW = 18;
  localparam int unsigned ProdW = ScaledW + RecipW + 1;
  localparam int unsigned FracShift = 20;
  localparam int unsigned PosShift = 15;
  localparam int unsigned MaxCols = 8;
  localparam int unsigned MaxRows = 8;
  localparam int unsigned NumEnds = 2;
  localparam int unsigned NumAxes = 2;
  localparam int unsigned HistCols = 3;

  localparam logic signed [ScaledW-1:0] ScaledMax = {1'b0, {(ScaledW - 1) {1'b1}}};
  localparam logic signed [ScaledW-1:0] ScaledMin = {1'b1, {(ScaledW - 1) {1'b0}}};
  localparam logic signed [MESH_OFS_W-1:0] OfsMax = {1'b0, {(MESH_OFS_W - 1) {1'b1}}};
  localparam logic signed [MESH_OFS_W-1:0] OfsMin = {1'b1, {(MESH_OFS_W - 1) {1'b0}}};

  typedef logic signed [47:0] num_t;
  typedef logic signed [49:0] den_t;
  typedef logic signed [MESH_OFS_W-1:0] ofs_t;
  typedef logic signed [PosW-1:0] pos_t;
  typedef logic signed [TexW-1:0] tex_t;

  typedef struct packed {
    logic               valid;
    logic               probe;
    logic               skip;
    logic               prev_ok;
    logic               span2;
    logic [PROBE_W-1:0] k;
    logic [OUT_Y_W-1:0] y;
  } ctl_t;

  // Per vertex column: smallest and largest offset of each axis
  typedef struct packed {
    logic valid;
    ofs_t x_lo;
    ofs_t x_hi;
    ofs_t y_lo;
    ofs_t y_hi;
  } col_t;

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  ctl_t ctl[1:StageOut];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int s = 1; s <= StageOut; s++) begin
        ctl[s].valid <= 1'b0;
      end
    end else begin
      ctl[1].valid <= in_valid;
      for (int s = 2; s <= StageOut; s++) begin
        ctl[s].valid <= ctl[s-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    ctl[1].probe   <= in_probe;
    ctl[1].skip    <= in_skip;
    ctl[1].prev_ok <= in_prev_ok;
    ctl[1].span2   <= in_span2;
    ctl[1].k       <= in_k;
    ctl[1].y       <= in_y;
    for (int s = 2; s <= StageOut; s++) begin
      ctl[s].probe   <= ctl[s-1].probe;
      ctl[s].skip    <= ctl[s-1].skip;
      ctl[s].prev_ok <= ctl[s-1].prev_ok;
      ctl[s].span2   <= ctl[s-1].span2;
      ctl[s].k       <= ctl[s-1].k;
      ctl[s].y       <= ctl[s-1].y;
    end
  end

  // ==========================================================================
  // Mesh columns
  // ==========================================================================
  logic read_1;
  logic run_start_1;
  col_t column_2;
  logic read_2;
  logic run_start_2;
  col_t history[HistCols];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_1 <= 1'b0;
      read_2 <= 1'b0;
    end else begin
      read_1 <= in_valid && in_read;
      read_2 <= read_1;
    end
  end

  always_ff @(posedge clk) begin
    run_start_1 <= in_run_start;
    run_start_2 <= run_start_1;
  end

  // Bounds of each vertex row over the three channels, as a tree of
  // two compares, and of the column over both rows as the history is written
  function automatic ofs_t ofs_min(ofs_t first, ofs_t second);
    return (second < first) ? second : first;
  endfunction

  function automatic ofs_t ofs_max(ofs_t first, ofs_t second);
    return (second > first) ? second : first;
  endfunction

  ofs_t x_lo_2[2];
  ofs_t x_hi_2[2];
  ofs_t y_lo_2[2];
  ofs_t y_hi_2[2];

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      mesh_vert_t vert;
      vert = (r == 0) ? mesh_top : mesh_bottom;
      x_lo_2[r] <= ofs_min(ofs_min(vert.r_dx, vert.g_dx), vert.b_dx);
      x_hi_2[r] <= ofs_max(ofs_max(vert.r_dx, vert.g_dx), vert.b_dx);
      y_lo_2[r] <= ofs_min(ofs_min(vert.r_dy, vert.g_dy), vert.b_dy);
      y_hi_2[r] <= ofs_max(ofs_max(vert.r_dy, vert.g_dy), vert.b_dy);
    end
  end

  assign column_2 = '{
          valid: 1'b1,
          x_lo: ofs_min(x_lo_2[0], x_lo_2[1]),
          x_hi: ofs_max(x_hi_2[0], x_hi_2[1]),
          y_lo: ofs_min(y_lo_2[0], y_lo_2[1]),
          y_hi: ofs_max(y_hi_2[0], y_hi_2[1])
      };

  // The newest column read is in entry 0. A run starts at a new line or
  // after the walk moved, and forgets the columns before it.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int h = 0; h < HistCols; h++) begin
        history[h].valid <= 1'b0;
      end
    end else if (read_2) begin
      history[0] <= column_2;
      for (int h = 1; h < HistCols; h++) begin
        history[h] <= history[h-1];
        if (run_start_2) begin
          history[h].valid <= 1'b0;
        end
      end
    end
  end

  // Bounds of the probe: its last two columns, and the one before them when
  // the probe reaches into a second cell
  ofs_t mesh_lo_3   [NumAxes];
  ofs_t mesh_hi_3   [NumAxes];
  ofs_t mesh_lo_d   [StageBound:StageSpan] [NumAxes];
  ofs_t mesh_hi_d   [StageBound:StageSpan] [NumAxes];

  always_comb begin
    for (int a = 0; a < NumAxes; a++) begin
      mesh_lo_3[a] = '0;
      mesh_hi_3[a] = '0;
    end
    if (mesh_on) begin
      for (int a = 0; a < NumAxes; a++) begin
        mesh_lo_3[a] = OfsMax;
        mesh_hi_3[a] = OfsMin;
      end
      for (int h = 0; h < HistCols; h++) begin
        if (history[h].valid && (h < 2 || ctl[3].span2)) begin
          if (history[h].x_lo < mesh_lo_3[0]) mesh_lo_3[0] = history[h].x_lo;
          if (history[h].x_hi > mesh_hi_3[0]) mesh_hi_3[0] = history[h].x_hi;
          if (history[h].y_lo < mesh_lo_3[1]) mesh_lo_3[1] = history[h].y_lo;
          if (history[h].y_hi > mesh_hi_3[1]) mesh_hi_3[1] = history[h].y_hi;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    mesh_lo_d[StageBound] <= mesh_lo_3;
    mesh_hi_d[StageBound] <= mesh_hi_3;
    for (int s = StageBound + 1; s <= StageSpan; s++) begin
      mesh_lo_d[s] <= mesh_lo_d[s-1];
      mesh_hi_d[s] <= mesh_hi_d[s-1];
    end
  end

  // ==========================================================================
  // Homography at the probe start
  // ==========================================================================
  homography_t               hom_1;
  logic        [OUT_X_W-1:0] x_1;
  logic        [OUT_Y_W-1:0] y_1;

  always_ff @(posedge clk) begin
    hom_1 <= in_hom;
    x_1   <= in_x;
    y_1   <= in_y;
  end

  logic [43:0] ax_3;
  logic [43:0] by_3;
  logic [43:0] dx_3;
  logic [43:0] ey_3;
  logic [43:0] gx_3;
  logic [43:0] hy_3;

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_ax (
      .clk(clk),
      .a  (hom_1.a),
      .b  (x_1),
      .p  (ax_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_by (
      .clk(clk),
      .a  (hom_1.b),
      .b  (y_1),
      .p  (by_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_dx (
      .clk(clk),
      .a  (hom_1.d),
      .b  (x_1),
      .p  (dx_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_ey (
      .clk(clk),
      .a  (hom_1.e),
      .b  (y_1),
      .p  (ey_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_X_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_gx (
      .clk(clk),
      .a  (hom_1.g),
      .b  (x_1),
      .p  (gx_3)
  );

  pa_mult #(
      .A_W     (COEF_W),
      .B_W     (OUT_Y_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mult_hy (
      .clk(clk),
      .a  (hom_1.h),
      .b  (y_1),
      .p  (hy_3)
  );

  // Constant terms and the step coefficients, aligned with the products
  coef_t [1:0][5:0] terms;

  always_ff @(posedge clk) begin
    terms[0] <= {hom_1.a, hom_1.c, hom_1.d, hom_1.f, hom_1.g, hom_1.i};
    terms[1] <= terms[0];
  end

  num_t  x_4;
  num_t  y_4;
  den_t  w_4;
  coef_t a_4;
  coef_t d_4;
  coef_t g_4;

  always_ff @(posedge clk) begin
    x_4 <= 48'($signed(ax_3)) + 48'($signed(by_3)) + 48'(terms[1][4]);
    y_4 <= 48'($signed(dx_3)) + 48'($signed(ey_3)) + 48'(terms[1][2]);
    w_4 <= 50'($signed({terms[1][0], 16'd0})) + 50'($signed(gx_3)) + 50'($signed(hy_3));
    a_4 <= terms[1][5];
    d_4 <= terms[1][3];
    g_4 <= terms[1][1];
  end

  // ==========================================================================
  // Both ends of the segment
  // ==========================================================================
  // The end point is eight pixels on, which is one step of the walk.
  num_t [NumEnds-1:0][NumAxes-1:0] num_5;
  den_t [NumEnds-1:0]              den_5;

  always_ff @(posedge clk) begin
    num_5[0][0] <= x_4;
    num_5[0][1] <= y_4;
    den_5[0]    <= w_4;
    num_5[1][0] <= x_4 + (48'(a_4) <<< 3);
    num_5[1][1] <= y_4 + (48'(d_4) <<< 3);
    den_5[1]    <= w_4 + (50'(g_4) <<< 3);
  end

  logic [NumEnds-1:0] low_w_5;

  always_comb begin
    for (int e = 0; e < NumEnds; e++) begin
      low_w_5[e] = den_5[e] < $signed(50'(1) << W_MIN_LOG2);
    end
  end

  // ==========================================================================
  // Reciprocal
  // ==========================================================================
  logic [NumEnds-1:0][        5:0] exponent_12;
  logic [NumEnds-1:0][       23:0] recip_12;
  num_t [NumEnds-1:0][NumAxes-1:0] num_d       [StageEnd+1:StageRecip];
  logic                            low_w_d     [StageEnd+1:StageRecip];

  for (genvar e = 0; e < NumEnds; e++) begin : g_recip
    pa_recip u_recip (
        .clk     (clk),
        .w       (den_5[e][47:0]),
        .exponent(exponent_12[e]),
        .recip   (recip_12[e])
    );
  end

  always_ff @(posedge clk) begin
    num_d[StageEnd+1]   <= num_5;
    low_w_d[StageEnd+1] <= |low_w_5;
    for (int s = StageEnd + 2; s <= StageRecip; s++) begin
      num_d[s]   <= num_d[s-1];
      low_w_d[s] <= low_w_d[s-1];
    end
  end

  // ==========================================================================
  // Coarse division
  // ==========================================================================
  // The numerator is scaled to 16 times the position times the mantissa of
  // W, saturated, and multiplied by an 18-bit reciprocal of the mantissa.
  // The error stays below 0.4 pixel for positions inside the saturation.
  logic signed [ScaledW-1:0] scaled_13[NumEnds] [NumAxes];
  logic        [ RecipW-1:0] recip_13 [NumEnds];
  logic                      low_w_13;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NumEnds; e++) begin
      logic [5:0] shift;
      shift = exponent_12[e] - 6'(FracShift);
      recip_13[e] <= recip_12[e][23-:RecipW];
      for (int a = 0; a < NumAxes; a++) begin
        num_t value;
        value = num_d[StageRecip][e][a] >>> shift;
        if (value > 48'(ScaledMax)) begin
          scaled_13[e][a] <= ScaledMax;
        end else if (value < 48'(ScaledMin)) begin
          scaled_13[e][a] <= ScaledMin;
        end else begin
          scaled_13[e][a] <= ScaledW'(value);
        end
      end
    end
    low_w_13 <= low_w_d[StageRecip];
  end

  logic signed [ProdW-1:0] prod_14  [NumEnds][NumAxes];
  logic                    low_w_14;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NumEnds; e++) begin
      for (int a = 0; a < NumAxes; a++) begin
        prod_14[e][a] <= ProdW'(scaled_13[e][a] * $signed({1'b0, recip_13[e]}));
      end
    end
    low_w_14 <= low_w_13;
  end

  // ==========================================================================
  // Box in texels
  // ==========================================================================
  pos_t pos_lo_15[NumAxes];
  pos_t pos_hi_15[NumAxes];
  logic low_w_15;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAxes; a++) begin
      pos_t p0;
      pos_t p1;
      p0 = PosW'(prod_14[0][a] >>> PosShift);
      p1 = PosW'(prod_14[1][a] >>> PosShift);
      pos_lo_15[a] <= (p0 < p1) ? p0 : p1;
      pos_hi_15[a] <= (p0 < p1) ? p1 : p0;
    end
    low_w_15 <= low_w_14;
  end

  logic signed [SumW-1:0] sum_lo_16[NumAxes];
  logic signed [SumW-1:0] sum_hi_16[NumAxes];
  logic                   low_w_16;

  // One texel of margin on each side, and the second texel of the pair,
  // added here in 1/64 texel so that the tile stage starts from a register
  localparam logic signed [SumW-1:0] MarginLo = -SumW'(1 << SUBPIX_W);
  localparam logic signed [SumW-1:0] MarginHi = SumW'(2 << SUBPIX_W);

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAxes; a++) begin
      sum_lo_16[a] <= SumW'(pos_lo_15[a]) + SumW'(mesh_lo_d[StageSpan][a]) + MarginLo;
      sum_hi_16[a] <= SumW'(pos_hi_15[a]) + SumW'(mesh_hi_d[StageSpan][a]) + MarginHi;
    end
    low_w_16 <= low_w_15;
  end

  logic [TILE_X_W-1:0] tx0_17;
  logic [TILE_X_W-1:0] tx1_17;
  logic [TILE_Y_W-1:0] ty0_17;
  logic [TILE_Y_W-1:0] ty1_17;
  logic                empty_17;

  always_ff @(posedge clk) begin
    logic            outside;
    logic [TexW-1:0] first   [NumAxes];
    logic [TexW-1:0] last    [NumAxes];
    logic [TexW-1:0] tile_lo [NumAxes];
    logic [TexW-1:0] tile_hi [NumAxes];
    outside = 1'b0;
    for (int a = 0; a < NumAxes; a++) begin
      tex_t lo;
      tex_t hi;
      tex_t size;
      tex_t top;
      lo   = TexW'(sum_lo_16[a] >>> SUBPIX_W);
      hi   = TexW'(sum_hi_16[a] >>> SUBPIX_W);
      size = (a == 0) ? TexW'(src_w) : TexW'(src_h);
      top  = size - TexW'(1);
      if (border_mode == BORDER_COLOR && (hi < 0 || lo >= size)) begin
        outside = 1'b1;
      end
      first[a] = (lo < 0) ? '0 : ((lo >= size) ? top : lo);
      last[a] = (hi < 0) ? '0 : ((hi >= size) ? top : hi);
      tile_lo[a] = first[a] >> $clog2(TILE_DIM);
      tile_hi[a] = last[a] >> $clog2(TILE_DIM);
    end
    tx0_17 <= TILE_X_W'(tile_lo[0]);
    tx1_17 <= TILE_X_W'(tile_hi[0]);
    ty0_17 <= TILE_Y_W'(tile_lo[1]);
    ty1_17 <= TILE_Y_W'(tile_hi[1]);
    empty_17 <= outside || low_w_16 || !ctl[StageTile-1].probe || ctl[StageTile-1].skip
        || (tile_hi[0] - tile_lo[0] >= TexW'(MaxCols))
        || (tile_hi[1] - tile_lo[1] >= TexW'(MaxRows));
  end

  // ==========================================================================
  // Boxes of the previous line
  // ==========================================================================
  // A probe reads the box of the previous line and writes its own in the
  // same clock, and the RAM returns the old word.
  localparam int unsigned PrevW = 1 + 2 * TILE_X_W + 2 * TILE_Y_W;
  localparam int unsigned PrevDepth = 2 ** PROBE_W;

  logic [PrevW-1:0] prev_wdata;
  logic [PrevW-1:0] prev_rdata;
  logic             prev_we;

  assign prev_we    = ctl[StageTile].valid && ctl[StageTile].probe;
  assign prev_wdata = {!empty_17, tx0_17, tx1_17, ty0_17, ty1_17};

  pa_ram_1r1w #(
      .DEPTH(PrevDepth),
      .WIDTH(PrevW)
  ) u_prev (
      .clk  (clk),
      .we   (prev_we),
      .waddr(ctl[StageTile].k),
      .wdata(prev_wdata),
      .re   (prev_we),
      .raddr(ctl[StageTile].k),
      .rdata(prev_rdata)
  );

  // ==========================================================================
  // Output
  // ==========================================================================
  logic [TILE_X_W-1:0] tx0_18;
  logic [TILE_X_W-1:0] tx1_18;
  logic [TILE_Y_W-1:0] ty0_18;
  logic [TILE_Y_W-1:0] ty1_18;
  logic                empty_18;

  always_ff @(posedge clk) begin
    tx0_18   <= tx0_17;
    tx1_18   <= tx1_17;
    ty0_18   <= ty0_17;
    ty1_18   <= ty1_17;
    empty_18 <= empty_17;
  end

  logic prev_box_valid;

  assign prev_box_valid                           = prev_rdata[PrevW-1];

  assign out_valid                                = ctl[StageOut].valid && ctl[StageOut].probe;
  assign out_empty                                = empty_18;
  assign out_tx0                                  = tx0_18;
  assign out_tx1                                  = tx1_18;
  assign out_ty0                                  = ty0_18;
  assign out_ty1                                  = ty1_18;
  assign out_prev_valid                           = ctl[StageOut].prev_ok && prev_box_valid;
  assign {out_ptx0, out_ptx1, out_pty0, out_pty1} = prev_rdata[PrevW-2:0];
  assign out_y                                    = ctl[StageOut].y;
  assign out_k                                    = ctl[StageOut].k;

endmodule
