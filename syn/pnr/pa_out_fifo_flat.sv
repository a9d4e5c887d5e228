// ============================================================================
// pa_out_fifo_flat.sv : flat-port wrapper of the output FIFO for layout
// ============================================================================

module pa_out_fifo_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_disp,
    input logic rst_disp_n,

    // ========================================================================
    // Core side
    // ========================================================================
    input  logic                   quad_valid,
    output logic                   quad_ready,
    input  out_quad_t              quad_data,
    input  logic                   frame_flush,
    input  logic                   frame_run,
    input  logic                   frame_abort,
    input  logic [FRAME_NUM_W-1:0] frame_num,
    input  logic                   eye_en,
    input  logic                   cfg_load,
    input  rgb_t                   fallback_color,
    output logic                   line_done,
    output logic                   underflow,
    output logic                   cnt_substituted,

    // ========================================================================
    // Display side
    // ========================================================================
    input  logic                   disp_running,
    input  logic                   disp_frame_start,
    input  logic [FRAME_NUM_W-1:0] disp_frame_num,
    input  logic                   disp_active,
    input  logic                   disp_sof,
    input  logic                   disp_sol,
    input  logic                   disp_eol,
    output logic                   pix_valid,
    output logic [     QUAD_W-1:0] pix_data,
    output logic                   pix_sof,
    output logic                   pix_sol,
    output logic                   pix_eol
);

  pa_out_if quad ();
  pa_frame_if frame ();
  pa_disp_if disp ();
  pa_stream_if stream ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign quad.valid        = quad_valid;
  assign quad.data         = quad_data;
  assign quad_ready        = quad.ready;

  assign frame.flush       = frame_flush;
  assign frame.run         = frame_run;
  assign frame.abort       = frame_abort;
  assign frame.frame       = frame_num;

  assign disp.running      = disp_running;
  assign disp.frame_start  = disp_frame_start;
  assign disp.frame_num    = disp_frame_num;
  assign disp.active       = disp_active;
  assign disp.sof          = disp_sof;
  assign disp.sol          = disp_sol;
  assign disp.eol          = disp_eol;

  assign pix_valid         = stream.valid;
  assign pix_data          = stream.data;
  assign pix_sof           = stream.sof;
  assign pix_sol           = stream.sol;
  assign pix_eol           = stream.eol;

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  pa_out_fifo u_out_fifo (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .clk_disp       (clk_disp),
      .rst_disp_n     (rst_disp_n),
      .in             (quad),
      .frame          (frame),
      .eye_en         (eye_en),
      .cfg_load       (cfg_load),
      .fallback_color (fallback_color),
      .line_done      (line_done),
      .underflow      (underflow),
      .cnt_substituted(cnt_substituted),
      .disp           (disp),
      .stream         (stream)
  );

endmodule
