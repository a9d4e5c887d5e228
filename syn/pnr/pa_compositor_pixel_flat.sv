// ============================================================================
// pa_compositor_pixel_flat.sv : flat-port wrapper of one compositor blend lane
// ============================================================================

module pa_compositor_pixel_flat
  import pa_pkg::*;
(
    input logic clk_core,

    // ========================================================================
    // Sampled pixel and its layer pixels
    // ========================================================================
    input sch_t  [    NUM_CH-1:0] color_in,
    input rgba_t [NUM_LAYERS-1:0] layer_pix,
    input logic  [NUM_LAYERS-1:0] layer_err,

    // ========================================================================
    // Blend and dither controls
    // ========================================================================
    input logic    [NUM_LAYERS-1:0] blend_use,
    input dither_e                  dither,
    input logic    [           3:0] dither_bias,

    // ========================================================================
    // Dithered pixel
    // ========================================================================
    output rgb_t pix_out
);

  // ==========================================================================
  // Blend lane
  // ==========================================================================
  pa_compositor_pixel u_pixel (
      .clk        (clk_core),
      .color_in   (color_in),
      .layer_pix  (layer_pix),
      .layer_err  (layer_err),
      .blend_use  (blend_use),
      .dither     (dither),
      .dither_bias(dither_bias),
      .pix_out    (pix_out)
  );

endmodule
