// ============================================================================
// pa_compositor.sv : layer blend and ordered dither of one eye
// ============================================================================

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

  localparam int unsigned SkidDepth = 16;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);

  // ==========================================================================
  // Intake, stage control and skid FIFO
  // ==========================================================================
  // The intake and credit state is brought out for the bound checkers.
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_LAYERS-1:0]      covered;
  logic [NUM_LAYERS-1:0]      layer_missing;
  logic                       aborted;
  logic                       accept;
  logic [SkidCountW-1:0]      skid_count;
  logic [           3:0]      inflight;
  logic                       push;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_LAYERS-1:0]      blend_use;
  logic [  QUAD_PIX-1:0][3:0] dither_bias;
  rgb_t [  QUAD_PIX-1:0]      dither_pix;

  pa_compositor_ctrl #(
      .SKID_DEPTH  (SkidDepth),
      .SKID_COUNT_W(SkidCountW)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .cfg          (cfg),
      .pix_in       (pix_in),
      .layers       (layers),
      .out          (out),
      .cnt_quad_out (cnt_quad_out),
      .blend_use    (blend_use),
      .dither_bias  (dither_bias),
      .dither_pix   (dither_pix),
      .covered      (covered),
      .layer_missing(layer_missing),
      .aborted      (aborted),
      .accept       (accept),
      .skid_count   (skid_count),
      .inflight     (inflight),
      .push         (push)
  );

  // ==========================================================================
  // Blend lanes, one per quad pixel
  // ==========================================================================
  for (genvar k = 0; k < QUAD_PIX; k++) begin : g_pixel
    rgba_t [NUM_LAYERS-1:0] layer_pix;

    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
      assign layer_pix[l] = layers.data[l][k];
    end

    pa_compositor_pixel u_pixel (
        .clk        (clk),
        .color_in   (pix_in.data.pix[k]),
        .layer_pix  (layer_pix),
        .layer_err  (layers.err),
        .blend_use  (blend_use),
        .dither     (cfg.dither),
        .dither_bias(dither_bias[k]),
        .pix_out    (dither_pix[k])
    );
  end

endmodule
