// ============================================================================
// pa_mesh_blend.sv : vertical mesh interpolation of one channel axis
// ============================================================================

module pa_mesh_blend
  import pa_pkg::*;
(
    input  logic                         clk,
    input  logic        [    CELL_W-1:0] cell_w,
    input  logic        [    CELL_W-1:0] weight_top,
    input  logic        [    CELL_W-1:0] weight_bottom,
    input  logic        [MESH_OFS_W-1:0] top,
    input  logic        [MESH_OFS_W-1:0] bottom,
    input  logic                         valid,
    input  logic                         start,
    input  logic                         step,
    output logic signed [          28:0] value
);

  typedef logic signed [23:0] blend_t;

  // ==========================================================================
  // Row blend
  // ==========================================================================
  blend_t l_2;
  blend_t l_prev;

  always_ff @(posedge clk) begin
    logic signed [MESH_OFS_W-1:0] top_s;
    logic signed [MESH_OFS_W-1:0] bottom_s;
    top_s    = top;
    bottom_s = bottom;
    l_2 <= 24'(top_s * $signed({1'b0, weight_top})) + 24'(bottom_s * $signed({1'b0, weight_bottom}));
  end

  // ==========================================================================
  // Start value or step
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid) begin
      l_prev <= l_2;
    end
    if (start) begin
      value <= 29'(l_2 * $signed({1'b0, cell_w}));
    end else if (step) begin
      value <= 29'(l_2) - 29'(l_prev);
    end else begin
      value <= '0;
    end
  end

endmodule
