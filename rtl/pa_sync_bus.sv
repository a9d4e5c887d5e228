// ============================================================================
// pa_sync_bus.sv : capture of a held bus from another domain
// ============================================================================

module pa_sync_bus #(
    parameter int unsigned             WIDTH       = 32,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    input  logic             dst_load,
    input  logic [WIDTH-1:0] src_data,
    output logic [WIDTH-1:0] dst_data
);

  // The bus is not synchronized bit by bit. The source must hold src_data
  // for at least one destination clock before a load whose value is used.
  // A load of a moving bus can capture a mix of old and new bits, so such a
  // value must be replaced by a later load before it is used.
  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_data <= RESET_VALUE;
    end else if (dst_load) begin
      dst_data <= src_data;
    end
  end

endmodule
