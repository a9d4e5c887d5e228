// ============================================================================
// pa_scan_box_tile.sv : tile box of a probe and its control pipeline
// ============================================================================

module pa_scan_box_tile
  import pa_pkg::*;
#(
    localparam int unsigned ProdW = 40
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            clear,
    input  logic [SRC_DIM_W-1:0]                            src_w,
    input  logic [SRC_DIM_W-1:0]                            src_h,
    input  logic                                            border_mode,
    input  logic                                            in_valid,
    input  logic                                            in_probe,
    input  logic                                            in_skip,
    input  logic                                            in_prev_ok,
    input  logic                                            in_span2,
    input  logic [  PROBE_W-1:0]                            in_k,
    input  logic [  OUT_Y_W-1:0]                            in_y,
    input  logic [          1:0]                            low_w_5,
    input  logic [          1:0][           1:0][ProdW-1:0] prod_14,
    input  logic [          1:0][MESH_OFS_W-1:0]            mesh_lo,
    input  logic [          1:0][MESH_OFS_W-1:0]            mesh_hi,
    output logic                                            span2_3,
    output logic                                            out_valid,
    output logic                                            out_empty,
    output logic [ TILE_X_W-1:0]                            out_tx0,
    output logic [ TILE_X_W-1:0]                            out_tx1,
    output logic [ TILE_Y_W-1:0]                            out_ty0,
    output logic [ TILE_Y_W-1:0]                            out_ty1,
    output logic                                            out_prev_valid,
    output logic [ TILE_X_W-1:0]                            out_ptx0,
    output logic [ TILE_X_W-1:0]                            out_ptx1,
    output logic [ TILE_Y_W-1:0]                            out_pty0,
    output logic [ TILE_Y_W-1:0]                            out_pty1,
    output logic [  OUT_Y_W-1:0]                            out_y,
    output logic [  PROBE_W-1:0]                            out_k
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

  localparam int unsigned PosW = 25;
  localparam int unsigned SumW = 27;
  localparam int unsigned TexW = 21;
  localparam int unsigned PosShift = 15;
  localparam int unsigned MaxCols = 8;
  localparam int unsigned MaxRows = 8;
  localparam int unsigned NumAxes = 2;

  typedef logic signed [PosW-1:0] pos_t;
  typedef logic signed [TexW-1:0] tex_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [MESH_OFS_W-1:0] ofs_t;

  typedef struct packed {
    logic               valid;
    logic               probe;
    logic               skip;
    logic               prev_ok;
    logic               span2;
    logic [PROBE_W-1:0] k;
    logic [OUT_Y_W-1:0] y;
  } ctl_t;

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

  assign span2_3 = ctl[3].span2;

  // Small W at either end, carried along the reciprocal
  logic low_w_d  [StageEnd+1:StageRecip];
  logic low_w_13;
  logic low_w_14;

  always_ff @(posedge clk) begin
    low_w_d[StageEnd+1] <= |low_w_5;
    for (int s = StageEnd + 2; s <= StageRecip; s++) begin
      low_w_d[s] <= low_w_d[s-1];
    end
    low_w_13 <= low_w_d[StageRecip];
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
      p0 = PosW'(prod_t'(prod_14[0][a]) >>> PosShift);
      p1 = PosW'(prod_t'(prod_14[1][a]) >>> PosShift);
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
      sum_lo_16[a] <= SumW'(pos_lo_15[a]) + SumW'(ofs_t'(mesh_lo[a])) + MarginLo;
      sum_hi_16[a] <= SumW'(pos_hi_15[a]) + SumW'(ofs_t'(mesh_hi[a])) + MarginHi;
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
