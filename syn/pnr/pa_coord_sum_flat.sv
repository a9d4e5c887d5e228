// ============================================================================
// pa_coord_sum_flat.sv : coordinate sum and range check of one pixel
// ============================================================================

module pa_coord_sum_flat
  import pa_pkg::*;
(
    input logic clk_core,

    input  logic   [         12:0]       n,
    input  logic   [          1:0][28:0] hom_q,
    input  logic   [          1:0][11:0] hom_r,
    input  logic   [2*NUM_CH-1:0][19:0] mesh_q,
    input  logic   [2*NUM_CH-1:0][11:0] mesh_r,
    input  logic                         low_w,
    input  logic   [          1:0]       coarse,
    output coord_t [  NUM_CH-1:0]        coord,
    output logic                         outside
);

  // ==========================================================================
  // Pixel sum
  // ==========================================================================
  pa_coord_sum u_sum (
      .clk    (clk_core),
      .n      (n),
      .hom_q  (hom_q),
      .hom_r  (hom_r),
      .mesh_q (mesh_q),
      .mesh_r (mesh_r),
      .low_w  (low_w),
      .coarse (coarse),
      .coord  (coord),
      .outside(outside)
  );

endmodule
