// ============================================================================
// pa_sync_bus_chk.sv : load and hold checks for pa_sync_bus
// ============================================================================

module pa_sync_bus_chk #(
    parameter int unsigned             WIDTH       = 32,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_load,
    input logic [WIDTH-1:0] src_data,
    input logic [WIDTH-1:0] dst_data
);

  // Checks start after the first clock of reset, because the state before
  // that is the random power-up state.
  logic started = 1'b0;

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      started <= 1'b1;
    end
  end

  a_reset_value :
  assert property (@(posedge dst_clk) disable iff (!started) !dst_rst_n |=> dst_data == RESET_VALUE)
  else $error("pa_sync_bus: %h after reset, expected %h", dst_data, RESET_VALUE);

  a_loaded :
  assert property (@(posedge dst_clk) disable iff (!started)
      dst_rst_n && dst_load |=> dst_data == $past(
      src_data
  ))
  else $error("pa_sync_bus: %h loaded, bus was %h", dst_data, $past(src_data));

  a_held :
  assert property (@(posedge dst_clk) disable iff (!started) dst_rst_n && !dst_load |=> $stable(
      dst_data
  ))
  else $error("pa_sync_bus: value changed without a load");

endmodule
