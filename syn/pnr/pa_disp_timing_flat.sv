// ============================================================================
// pa_disp_timing_flat.sv : flat-port wrapper of the display timing for layout
// ============================================================================

// The register inputs are core-domain ports and carry a reg_ prefix, because
// the constraints place every port named disp_* in the display domain.
module pa_disp_timing_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_disp,
    input logic rst_disp_n,

    // ========================================================================
    // Core registers
    // ========================================================================
    input logic      reg_disp_en,
    input disp_cfg_t reg_disp_cfg,

    // ========================================================================
    // Display domain
    // ========================================================================
    output logic                   disp_running,
    output logic                   disp_frame_start,
    output logic [FRAME_NUM_W-1:0] disp_frame_num,
    output logic                   disp_active,
    output logic                   disp_sof,
    output logic                   disp_sol,
    output logic                   disp_eol,

    // ========================================================================
    // Core domain
    // ========================================================================
    output logic                   core_frame_start,
    output logic [FRAME_NUM_W-1:0] core_frame_num,
    output logic                   core_slice_latch,
    output logic [    SLICE_W-1:0] core_slice,
    output logic                   core_running,
    output logic                   core_disp_in_reset
);

  pa_disp_if disp ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign disp_running     = disp.running;
  assign disp_frame_start = disp.frame_start;
  assign disp_frame_num   = disp.frame_num;
  assign disp_active      = disp.active;
  assign disp_sof         = disp.sof;
  assign disp_sol         = disp.sol;
  assign disp_eol         = disp.eol;

  // ==========================================================================
  // Display timing
  // ==========================================================================
  pa_disp_timing u_disp_timing (
      .clk_disp          (clk_disp),
      .rst_disp_n        (rst_disp_n),
      .clk_core          (clk_core),
      .rst_core_n        (rst_core_n),
      .disp_en           (reg_disp_en),
      .disp_cfg          (reg_disp_cfg),
      .disp              (disp),
      .core_frame_start  (core_frame_start),
      .core_frame_num    (core_frame_num),
      .core_slice_latch  (core_slice_latch),
      .core_slice        (core_slice),
      .core_running      (core_running),
      .core_disp_in_reset(core_disp_in_reset)
  );

endmodule
