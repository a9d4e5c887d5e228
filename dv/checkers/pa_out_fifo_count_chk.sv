// ============================================================================
// pa_out_fifo_count_chk.sv : substituted-quad count checks
// ============================================================================

module pa_out_fifo_count_chk #(
    parameter int unsigned COUNT_W = 10
) (
    input logic               clk_core,
    input logic               rst_core_n,
    input logic               side_core_active,
    input logic [COUNT_W-1:0] sub_seen,
    input logic [COUNT_W-1:0] sub_synced,
    input logic               cnt_substituted
);

  localparam logic [COUNT_W-1:0] HalfRange = COUNT_W'(1) << (COUNT_W - 1);

  // Checks start once the core has seen two clocks of reset, because the
  // state before that is the random power-up state.
  logic [1:0] core_resets = '0;
  logic       core_started;

  assign core_started = core_resets == 2'd2;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n && !core_started) begin
      core_resets <= core_resets + 1'b1;
    end
  end

  a_seen_behind_synced :
  assert property (@(posedge clk_core) disable iff (!core_started || !side_core_active)
      COUNT_W'(sub_synced - sub_seen) < HalfRange)
  else
    $error("pa_out_fifo: core count %0d overtook the synchronized count %0d", sub_seen, sub_synced);

endmodule
