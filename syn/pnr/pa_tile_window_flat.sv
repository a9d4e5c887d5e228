// ============================================================================
// pa_tile_window_flat.sv : flat-port wrapper of the lookup window stage
// ============================================================================

module pa_tile_window_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and source geometry
    // ========================================================================
    input logic                   frame_flush,
    input logic                   frame_run,
    input logic                   frame_abort,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic [  SRC_DIM_W-1:0] src_width,
    input logic [  SRC_DIM_W-1:0] src_height,
    input logic                   border_mode,

    // ========================================================================
    // Coordinate quads and window passes
    // ========================================================================
    input  logic        quad_valid,
    output logic        quad_ready,
    input  quad_coord_t quad_data,
    output logic        pass_valid,
    input  logic        pass_ready,
    output pass_t       pass_data,

    output logic busy
);

  pa_frame_if frame ();
  pa_quad_if quad ();
  pa_pass_if pass ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush = frame_flush;
  assign frame.run   = frame_run;
  assign frame.abort = frame_abort;
  assign frame.frame = frame_num;

  assign quad.valid  = quad_valid;
  assign quad.data   = quad_data;
  assign quad_ready  = quad.ready;

  assign pass_valid  = pass.valid;
  assign pass_data   = pass.data;
  assign pass.ready  = pass_ready;

  // ==========================================================================
  // Window stage
  // ==========================================================================
  pa_tile_window u_window (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .frame      (frame),
      .src_width  (src_width),
      .src_height (src_height),
      .border_mode(border_mode),
      .quad_in    (quad),
      .pass_out   (pass),
      .busy       (busy)
  );

endmodule
