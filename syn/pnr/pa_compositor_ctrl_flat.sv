// ============================================================================
// pa_compositor_ctrl_flat.sv : flat-port wrapper of the compositor control
// ============================================================================

module pa_compositor_ctrl_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and configuration
    // ========================================================================
    input logic                       frame_flush,
    input logic                       frame_run,
    input logic                       frame_abort,
    input logic     [FRAME_NUM_W-1:0] frame_num,
    input eye_cfg_t                   cfg,

    // ========================================================================
    // Sampled quads and layer quads
    // ========================================================================
    input  logic                                      samp_valid,
    output logic                                      samp_ready,
    input  samp_quad_t                                samp_data,
    input  logic       [NUM_LAYERS-1:0]               layer_valid,
    output logic       [NUM_LAYERS-1:0]               layer_ready,
    input  rgba_t      [NUM_LAYERS-1:0][QUAD_PIX-1:0] layer_data,
    input  logic       [NUM_LAYERS-1:0]               layer_err,

    // ========================================================================
    // Blend lane controls and dithered pixels
    // ========================================================================
    output logic [NUM_LAYERS-1:0]      blend_use,
    output logic [  QUAD_PIX-1:0][3:0] dither_bias,
    input  rgb_t [  QUAD_PIX-1:0]      dither_pix,

    // ========================================================================
    // Intake and credit state
    // ========================================================================
    output logic [NUM_LAYERS-1:0] covered,
    output logic [NUM_LAYERS-1:0] layer_missing,
    output logic                  aborted,
    output logic                  accept,
    output logic [           4:0] skid_count,
    output logic [           3:0] inflight,
    output logic                  push,

    // ========================================================================
    // Output quads
    // ========================================================================
    output logic      out_valid,
    input  logic      out_ready,
    output out_quad_t out_data,

    output logic cnt_quad_out
);

  pa_frame_if frame ();
  pa_pix_if samples ();
  pa_layer_if layers ();
  pa_out_if out ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush   = frame_flush;
  assign frame.run     = frame_run;
  assign frame.abort   = frame_abort;
  assign frame.frame   = frame_num;

  assign samples.valid = samp_valid;
  assign samples.data  = samp_data;
  assign samp_ready    = samples.ready;

  assign layers.valid  = layer_valid;
  assign layers.data   = layer_data;
  assign layers.err    = layer_err;
  assign layer_ready   = layers.ready;

  assign out_valid     = out.valid;
  assign out_data      = out.data;
  assign out.ready     = out_ready;

  // ==========================================================================
  // Compositor control
  // ==========================================================================
  pa_compositor_ctrl #(
      .SKID_DEPTH  (16),
      .SKID_COUNT_W(5)
  ) u_ctrl (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .frame        (frame),
      .cfg          (cfg),
      .pix_in       (samples),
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

endmodule
