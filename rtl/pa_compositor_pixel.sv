// ============================================================================
// pa_compositor_pixel.sv : layer blend and dither of one quad pixel
// ============================================================================

module pa_compositor_pixel
  import pa_pkg::*;
(
    input  logic                     clk,
    input  sch_t    [    NUM_CH-1:0] color_in,
    input  rgba_t   [NUM_LAYERS-1:0] layer_pix,
    input  logic    [NUM_LAYERS-1:0] layer_err,
    input  logic    [NUM_LAYERS-1:0] blend_use,
    input  dither_e                  dither,
    input  logic    [FRAC_OUT_W-1:0] dither_bias,
    output rgb_t                     pix_out
);

  // ==========================================================================
  // Blend stages
  // ==========================================================================
  // Stage 0 holds the accepted pixel. Layer l blends in stages 2l + 1
  // (product) and 2l + 2 (sum), and the dither stage follows.
  localparam int unsigned AlphaW = CH_W + 1;
  localparam int unsigned ProdW = SCH_W + AlphaW;
  localparam logic [SCH_W-1:0] ChannelMax = '1;
  localparam logic [AlphaW-1:0] AlphaOne = 1 << CH_W;

  typedef logic [NUM_CH-1:0][SCH_W-1:0] pix_ch_t;
  typedef logic [NUM_CH-1:0][ProdW-1:0] pix_prod_t;

  // ==========================================================================
  // Accepted pixel and its layer pixels
  // ==========================================================================
  pix_ch_t                  color_0;
  rgba_t   [NUM_LAYERS-1:0] layer_0;

  always_ff @(posedge clk) begin
    color_0 <= color_in;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      // A failed layer row is transparent
      layer_0[l] <= layer_err[l] ? '0 : layer_pix[l];
    end
  end

  // ==========================================================================
  // Layer blend, bottom to top
  // ==========================================================================
  pix_ch_t color_stage[0:NUM_LAYERS];

  assign color_stage[0] = color_0;

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    rgba_t     [NUM_LAYERS-1:0] layer_in;
    rgba_t     [NUM_LAYERS-1:0] layer_prod;
    // The copies after the top layer are not read.
    // verilator lint_off UNUSEDSIGNAL
    rgba_t     [NUM_LAYERS-1:0] layer_sum;
    // verilator lint_on UNUSEDSIGNAL
    pix_ch_t                    color_prod;
    pix_prod_t                  product;
    pix_ch_t                    color_sum;

    if (l == 0) begin : g_first
      assign layer_in = layer_0;
    end else begin : g_next
      assign layer_in = g_layer[l-1].layer_sum;
    end

    // Product C (1024 - a'), a' = A + floor(A / 512)
    always_ff @(posedge clk) begin
      logic [AlphaW-1:0] alpha;
      logic [AlphaW-1:0] keep;
      alpha = {1'b0, layer_in[l].a} + AlphaW'(layer_in[l].a[CH_W-1]);
      keep  = AlphaOne - alpha;
      for (int c = 0; c < NUM_CH; c++) begin
        product[c] <= color_stage[l][c] * keep;
      end
      color_prod <= color_stage[l];
      layer_prod <= layer_in;
    end

    // Sum with rounding and saturation
    always_ff @(posedge clk) begin
      for (int c = 0; c < NUM_CH; c++) begin
        // The bits below the rounding point are not read.
        // verilator lint_off UNUSEDSIGNAL
        logic [ProdW:0] blended;
        // verilator lint_on UNUSEDSIGNAL
        ch_t            layer_ch;
        case (c)
          CH_R:    layer_ch = layer_prod[l].r;
          CH_G:    layer_ch = layer_prod[l].g;
          default: layer_ch = layer_prod[l].b;
        endcase
        // 16 L is added above the rounding point, so one add gives
        // 16 L + floor((C (1024 - a') + 512) / 1024) and its overflow bits.
        blended = (ProdW + 1)'({layer_ch, SCH_W'(0)}) + (ProdW + 1)'(product[c]) + (ProdW + 1)'(512);
        if (!blend_use[l]) begin
          color_sum[c] <= color_prod[c];
        end else if (blended[ProdW:SCH_W+CH_W] != '0) begin
          color_sum[c] <= ChannelMax;
        end else begin
          color_sum[c] <= blended[SCH_W+CH_W-1:CH_W];
        end
      end
      layer_sum <= layer_prod;
    end

    assign color_stage[l+1] = color_sum;
  end

  // ==========================================================================
  // Ordered dither
  // ==========================================================================
  // The bias is added at the lowest kept bit of the depth, and a carry out of
  // the sum saturates the channel at the top code of that depth.
  localparam int unsigned LevelW = SCH_W + 1;
  localparam int unsigned Drop8 = CH_W - 8;
  localparam int unsigned Drop6 = CH_W - 6;
  localparam ch_t Top8 = ch_t'('1) << Drop8;
  localparam ch_t Top6 = ch_t'('1) << Drop6;
  localparam ch_t Top10 = '1;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      // Each depth reads its own upper bits of the sum.
      // verilator lint_off UNUSEDSIGNAL
      logic [LevelW-1:0] level;
      // verilator lint_on UNUSEDSIGNAL
      ch_t               o;
      case (dither)
        DITHER_8: begin
          level = LevelW'(color_stage[NUM_LAYERS][c]) + (LevelW'(dither_bias) << Drop8);
          o = level[SCH_W] ? Top8 : {level[SCH_W-1:FRAC_OUT_W+Drop8], Drop8'(0)};
        end
        DITHER_6: begin
          level = LevelW'(color_stage[NUM_LAYERS][c]) + (LevelW'(dither_bias) << Drop6);
          o = level[SCH_W] ? Top6 : {level[SCH_W-1:FRAC_OUT_W+Drop6], Drop6'(0)};
        end
        default: begin
          level = LevelW'(color_stage[NUM_LAYERS][c]) + LevelW'(dither_bias);
          o = level[SCH_W] ? Top10 : level[SCH_W-1:FRAC_OUT_W];
        end
      endcase
      case (c)
        CH_R:    pix_out.r <= o;
        CH_G:    pix_out.g <= o;
        default: pix_out.b <= o;
      endcase
    end
  end

endmodule
