// ============================================================================
// pa_compositor.sv : layer blend and ordered dither of one eye
// ============================================================================

// Only the layer and dither fields of cfg, and flush and abort of frame,
// are used. The sampler error flags end here.
// verilator lint_off UNUSEDSIGNAL
module pa_compositor
  import pa_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           pa_frame_if.unit frame,
    input  eye_cfg_t        cfg,
           pa_pix_if.dst    pix_in,
           pa_layer_if.dst  layers,
           pa_out_if.src    out,
    output logic            cnt_quad_out
);
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Pipeline stages
  // ==========================================================================
  // Stage 0 holds the accepted quad. Layer l blends in stages 2l + 1 (product)
  // and 2l + 2 (sum), the dither stage follows and the last stage writes the
  // skid FIFO.
  localparam int unsigned DitherStage = 2 * NUM_LAYERS + 1;
  localparam int unsigned LastStage = DitherStage;
  localparam int unsigned SkidDepth = 16;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned ProdW = SCH_W + 11;
  localparam logic [SCH_W-1:0] ChannelMax = '1;

  typedef logic [QUAD_PIX-1:0][NUM_CH-1:0][SCH_W-1:0] quad_ch_t;
  typedef logic [QUAD_PIX-1:0][NUM_CH-1:0][ProdW-1:0] quad_prod_t;

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [1:0]             row;
    logic                   sof;
    logic                   eol;
  } tag_t;

  // ==========================================================================
  // Layer coverage of the offered quad
  // ==========================================================================
  logic [NUM_LAYERS-1:0] covered;
  logic [NUM_LAYERS-1:0] layer_missing;
  logic                  aborted;
  logic                  accept;
  logic                  credit;
  logic [SkidCountW-1:0] skid_count;
  logic [           3:0] inflight;
  logic                  push;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic [OUT_QX_W:0] qx_end;
      logic [ OUT_Y_W:0] y_end;
      qx_end = {1'b0, cfg.layer[l].qx0} + {1'b0, cfg.layer[l].qw};
      y_end = {1'b0, cfg.layer[l].y0} + {1'b0, cfg.layer[l].h};
      covered[l] = cfg.layer[l].en
          && (pix_in.data.qx >= cfg.layer[l].qx0) && ({1'b0, pix_in.data.qx} < qx_end)
          && (pix_in.data.line >= cfg.layer[l].y0) && ({1'b0, pix_in.data.line} < y_end);
      layer_missing[l] = covered[l] && !layers.valid[l];
    end
  end

  // After an abort every offered quad is taken and dropped until the flush,
  // so that no unit upstream waits on the compositor.
  assign credit       = (32'(skid_count) + 32'(inflight)) < SkidDepth;
  assign accept       = pix_in.valid && !aborted && credit && (layer_missing == '0);
  assign pix_in.ready = aborted ? 1'b1 : (credit && (layer_missing == '0));

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layers.ready[l] = aborted ? 1'b1 : (accept && covered[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
    end else if (frame.flush) begin
      aborted <= 1'b0;
    end else if (frame.abort) begin
      aborted <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage valid and tags
  // ==========================================================================
  logic stage_valid[0:LastStage];
  tag_t stage_tag  [0:LastStage];

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || frame.abort || aborted) begin
      for (int s = 0; s <= LastStage; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[0] <= accept;
      for (int s = 1; s <= LastStage; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0].frame <= pix_in.data.frame;
    stage_tag[0].row   <= pix_in.data.line[1:0];
    stage_tag[0].sof   <= pix_in.data.sof;
    stage_tag[0].eol   <= pix_in.data.eol;
    for (int s = 1; s <= LastStage; s++) begin
      stage_tag[s] <= stage_tag[s-1];
    end
  end

  assign push = stage_valid[LastStage];

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || frame.abort || aborted) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + 4'(accept) - 4'(push);
    end
  end

  // ==========================================================================
  // Accepted quad and its layer pixels
  // ==========================================================================
  quad_ch_t                                color_0;
  rgba_t    [NUM_LAYERS-1:0][QUAD_PIX-1:0] layer_0;
  logic     [NUM_LAYERS-1:0]               use_0;

  always_ff @(posedge clk) begin
    color_0 <= pix_in.data.pix;
    use_0   <= covered;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      // A failed layer row is transparent
      layer_0[l] <= layers.err[l] ? '0 : layers.data[l];
    end
  end

  // ==========================================================================
  // Layer blend, bottom to top
  // ==========================================================================
  quad_ch_t color_stage[0:NUM_LAYERS];

  assign color_stage[0] = color_0;

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    rgba_t      [NUM_LAYERS-1:0][QUAD_PIX-1:0] layer_in;
    logic       [NUM_LAYERS-1:0]               use_in;
    rgba_t      [NUM_LAYERS-1:0][QUAD_PIX-1:0] layer_prod;
    logic       [NUM_LAYERS-1:0]               use_prod;
    // The copies after the top layer are not read.
    // verilator lint_off UNUSEDSIGNAL
    rgba_t      [NUM_LAYERS-1:0][QUAD_PIX-1:0] layer_sum;
    logic       [NUM_LAYERS-1:0]               use_sum;
    // verilator lint_on UNUSEDSIGNAL
    quad_ch_t                                  color_prod;
    quad_prod_t                                product;
    quad_ch_t                                  color_sum;

    if (l == 0) begin : g_first
      assign layer_in = layer_0;
      assign use_in   = use_0;
    end else begin : g_next
      assign layer_in = g_layer[l-1].layer_sum;
      assign use_in   = g_layer[l-1].use_sum;
    end

    // Product C (1024 - a'), a' = A + floor(A / 512)
    always_ff @(posedge clk) begin
      for (int k = 0; k < QUAD_PIX; k++) begin
        logic [10:0] alpha;
        logic [10:0] keep;
        alpha = {1'b0, layer_in[l][k].a} + 11'(layer_in[l][k].a[9]);
        keep  = 11'd1024 - alpha;
        for (int c = 0; c < NUM_CH; c++) begin
          product[k][c] <= color_stage[l][k][c] * keep;
        end
      end
      color_prod <= color_stage[l];
      layer_prod <= layer_in;
      use_prod   <= use_in;
    end

    // Sum with rounding and saturation
    always_ff @(posedge clk) begin
      for (int k = 0; k < QUAD_PIX; k++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          // The bits below the rounding point are not read.
          // verilator lint_off UNUSEDSIGNAL
          logic [ProdW:0] blended;
          // verilator lint_on UNUSEDSIGNAL
          ch_t            layer_ch;
          case (c)
            CH_R:    layer_ch = layer_prod[l][k].r;
            CH_G:    layer_ch = layer_prod[l][k].g;
            default: layer_ch = layer_prod[l][k].b;
          endcase
          // 16 L is added above the rounding point, so one add gives
          // 16 L + floor((C (1024 - a') + 512) / 1024) and its overflow bits.
          blended = (ProdW + 1)'({layer_ch, 14'd0}) + (ProdW + 1)'(product[k][c])
              + (ProdW + 1)'(512);
          if (!use_prod[l]) begin
            color_sum[k][c] <= color_prod[k][c];
          end else if (blended[ProdW:SCH_W+10] != '0) begin
            color_sum[k][c] <= ChannelMax;
          end else begin
            color_sum[k][c] <= blended[SCH_W+9:10];
          end
        end
      end
      layer_sum <= layer_prod;
      use_sum   <= use_prod;
    end

    assign color_stage[l+1] = color_sum;
  end

  // ==========================================================================
  // Ordered dither
  // ==========================================================================
  localparam logic [3:0] Bayer[4][4] = '{
      '{4'd0, 4'd8, 4'd2, 4'd10},
      '{4'd12, 4'd4, 4'd14, 4'd6},
      '{4'd3, 4'd11, 4'd1, 4'd9},
      '{4'd15, 4'd7, 4'd13, 4'd5}
  };

  out_quad_t dither_out;

  always_ff @(posedge clk) begin
    dither_out.frame <= stage_tag[DitherStage-1].frame;
    dither_out.sof   <= stage_tag[DitherStage-1].sof;
    dither_out.eol   <= stage_tag[DitherStage-1].eol;
    for (int k = 0; k < QUAD_PIX; k++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic [ 3:0] d;
        // Each depth reads its own upper bits of the sum.
        // verilator lint_off UNUSEDSIGNAL
        logic [14:0] level;
        // verilator lint_on UNUSEDSIGNAL
        ch_t         o;
        d = Bayer[stage_tag[DitherStage-1].row][k];
        case (cfg.dither)
          DITHER_8: begin
            level = {1'b0, color_stage[NUM_LAYERS][k][c]} + {9'd0, d, 2'd0};
            o = (level[14:6] > 9'd255) ? 10'd1020 : {level[13:6], 2'b00};
          end
          DITHER_6: begin
            level = {1'b0, color_stage[NUM_LAYERS][k][c]} + {7'd0, d, 4'd0};
            o = (level[14:8] > 7'd63) ? 10'd1008 : {level[13:8], 4'b0000};
          end
          default: begin
            level = {1'b0, color_stage[NUM_LAYERS][k][c]} + {11'd0, d};
            o = (level[14:4] > 11'd1023) ? 10'd1023 : level[13:4];
          end
        endcase
        case (c)
          CH_R:    dither_out.pix[k].r <= o;
          CH_G:    dither_out.pix[k].g <= o;
          default: dither_out.pix[k].b <= o;
        endcase
      end
    end
  end

  // ==========================================================================
  // Skid FIFO
  // ==========================================================================
  logic skid_valid;

  // The pipeline credit keeps the FIFO from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(SkidDepth),
      .WIDTH($bits(out_quad_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (frame.flush || frame.abort || aborted),
      .in_valid (push),
      .in_ready (),
      .in_data  (dither_out),
      .out_valid(skid_valid),
      .out_ready(out.ready),
      .out_data (out.data),
      .count    (skid_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out.valid = skid_valid && !aborted && !frame.abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_quad_out <= 1'b0;
    end else begin
      cnt_quad_out <= out.valid && out.ready;
    end
  end

endmodule
