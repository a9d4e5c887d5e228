// ============================================================================
// pa_scan_box_hom_flat.sv : flat-port wrapper of the probe homography terms
// ============================================================================

module pa_scan_box_hom_flat
  import pa_pkg::*;
(
    input logic clk_core,

    // ========================================================================
    // Probe start
    // ========================================================================
    input logic        [OUT_X_W-1:0] in_x,
    input logic        [OUT_Y_W-1:0] in_y,
    input homography_t               in_hom,

    // ========================================================================
    // Segment ends
    // ========================================================================
    output logic [1:0][ 1:0][47:0] out_num,
    output logic [1:0][49:0]       out_den,
    output logic [1:0]             out_low_w
);

  // ==========================================================================
  // Homography terms
  // ==========================================================================
  pa_scan_box_hom u_hom (
      .clk      (clk_core),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_hom   (in_hom),
      .out_num  (out_num),
      .out_den  (out_den),
      .out_low_w(out_low_w)
  );

endmodule
