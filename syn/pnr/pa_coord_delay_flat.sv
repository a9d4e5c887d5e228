// ============================================================================
// pa_coord_delay_flat.sv : quad operand delays of the perspective divide
// ============================================================================

module pa_coord_delay_flat
  import pa_pkg::*;
(
    input logic clk_core,

    // ========================================================================
    // Homography terms
    // ========================================================================
    input logic                             recip_w,
    input logic                             recip_nx,
    input logic               [       12:0] n,
    input logic signed [QUAD_PIX-1:0][48:0] w_4,
    input logic signed [QUAD_PIX-1:0][56:0] nx_6,
    input logic signed [QUAD_PIX-1:0][56:0] ny_6,

    // ========================================================================
    // Divider operands and flags
    // ========================================================================
    output logic        [QUAD_PIX-1:0][47:0] w_recip,
    output logic        [QUAD_PIX-1:0][47:0] w_div,
    output logic signed [QUAD_PIX-1:0][56:0] nx_div,
    output logic signed [QUAD_PIX-1:0][56:0] ny_div,
    input  logic        [QUAD_PIX-1:0][ 1:0] coarse,
    output logic        [QUAD_PIX-1:0]       low_w_split,
    output logic        [QUAD_PIX-1:0][ 1:0] coarse_split
);

  // ==========================================================================
  // Operand delays
  // ==========================================================================
  pa_coord_delay u_delay (
      .clk         (clk_core),
      .recip_w     (recip_w),
      .recip_nx    (recip_nx),
      .n           (n),
      .w_4         (w_4),
      .nx_6        (nx_6),
      .ny_6        (ny_6),
      .w_recip     (w_recip),
      .w_div       (w_div),
      .nx_div      (nx_div),
      .ny_div      (ny_div),
      .coarse      (coarse),
      .low_w_split (low_w_split),
      .coarse_split(coarse_split)
  );

endmodule
