// ============================================================================
// pa_bilinear_flat.sv : flat-port wrapper of one bilinear filter lane
// ============================================================================

module pa_bilinear_flat
  import pa_pkg::*;
(
    input logic clk_core,

    input  logic [         3:0][CH_W-1:0] texel,
    input  logic [SUBPIX_W-1:0]           fx,
    input  logic [SUBPIX_W-1:0]           fy,
    output logic [   SCH_W-1:0]           value
);

  // ==========================================================================
  // Filter lane
  // ==========================================================================
  pa_bilinear u_filter (
      .clk  (clk_core),
      .texel(texel),
      .fx   (fx),
      .fy   (fy),
      .value(value)
  );

endmodule
