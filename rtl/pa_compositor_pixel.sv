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
    input  logic    [           3:0] dither_bias,
    output rgb_t                     pix_out
);

  // ==========================================================================
  // Blend stages
  // ==========================================================================
  // Stage 0 holds the accepted pixel. Layer l blends in stages 2l + 1
  // (product) and 2l + 2 (sum), and the dither stage follows.
  localparam int unsigned ProdW = SCH_W + 11;
  localparam logic [SCH_W-1:0] ChannelMax = '1;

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
      logic [10:0] alpha;
      logic [10:0] keep;
      alpha = {1'b0, layer_in[l].a} + 11'(layer_in[l].a[9]);
      keep  = 11'd1024 - alpha;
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
        blended = (ProdW + 1)'({layer_ch, 14'd0}) + (ProdW + 1)'(product[c]) + (ProdW + 1)'(512);
        if (!blend_use[l]) begin
          color_sum[c] <= color_prod[c];
        end else if (blended[ProdW:SCH_W+10] != '0) begin
          color_sum[c] <= ChannelMax;
        end else begin
          color_sum[c] <= blended[SCH_W+9:10];
        end
      end
      layer_sum <= layer_prod;
    end

    assign color_stage[l+1] = color_sum;
  end

  // ==========================================================================
  // Ordered dither
  // ==========================================================================
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      // Each depth reads its own upper bits of the sum.
      // verilator lint_off UNUSEDSIGNAL
      logic [14:0] level;
      // verilator lint_on UNUSEDSIGNAL
      ch_t         o;
      case (dither)
        DITHER_8: begin
          level = {1'b0, color_stage[NUM_LAYERS][c]} + {9'd0, dither_bias, 2'd0};
          o = (level[14:6] > 9'd255) ? 10'd1020 : {level[13:6], 2'b00};
        end
        DITHER_6: begin
          level = {1'b0, color_stage[NUM_LAYERS][c]} + {7'd0, dither_bias, 4'd0};
          o = (level[14:8] > 7'd63) ? 10'd1008 : {level[13:8], 4'b0000};
        end
        default: begin
          level = {1'b0, color_stage[NUM_LAYERS][c]} + {11'd0, dither_bias};
          o = (level[14:4] > 11'd1023) ? 10'd1023 : level[13:4];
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
