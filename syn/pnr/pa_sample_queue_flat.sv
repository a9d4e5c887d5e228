// ============================================================================
// pa_sample_queue_flat.sv : flat-port wrapper of the sample queue for layout
// ============================================================================

module pa_sample_queue_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control
    // ========================================================================
    input logic                   frame_flush,
    input logic                   frame_run,
    input logic                   frame_abort,
    input logic [FRAME_NUM_W-1:0] frame_num,

    // ========================================================================
    // Quad records
    // ========================================================================
    input  logic      rec_in_valid,
    output logic      rec_in_ready,
    input  quad_rec_t rec_in_data,
    output logic      rec_out_valid,
    input  logic      rec_out_ready,
    output quad_rec_t rec_out_data,

    output logic busy
);

  pa_frame_if frame ();
  pa_rec_if rec_in ();
  pa_rec_if rec_out ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush   = frame_flush;
  assign frame.run     = frame_run;
  assign frame.abort   = frame_abort;
  assign frame.frame   = frame_num;

  assign rec_in.valid  = rec_in_valid;
  assign rec_in.data   = rec_in_data;
  assign rec_in_ready  = rec_in.ready;

  assign rec_out_valid = rec_out.valid;
  assign rec_out_data  = rec_out.data;
  assign rec_out.ready = rec_out_ready;

  // ==========================================================================
  // Sample queue
  // ==========================================================================
  pa_sample_queue u_queue (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .frame  (frame),
      .rec_in (rec_in),
      .rec_out(rec_out),
      .busy   (busy)
  );

endmodule
