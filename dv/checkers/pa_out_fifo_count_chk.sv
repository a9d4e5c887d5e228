// ============================================================================
// pa_out_fifo_count_chk.sv : substituted-quad count crossing checks
// ============================================================================

module pa_out_fifo_count_chk #(
    parameter int unsigned COUNT_W = 10
) (
    input logic               clk_core,
    input logic               rst_core_n,
    input logic               side_core_active,
    input logic [COUNT_W-1:0] sub_seen,
    input logic [COUNT_W-1:0] sub_synced,
    input logic               cnt_substituted,
    input logic               clk_disp,
    input logic               rst_disp_n,
    input logic               side_disp_active,
    input logic               side_disp_clear,
    input logic [COUNT_W-1:0] sub_gray
);

  localparam logic [COUNT_W-1:0] HalfRange = COUNT_W'(1) << (COUNT_W - 1);

  // Checks start once each side has seen two clocks of reset, because the
  // state before that is the random power-up state.
  logic [1:0] core_resets = '0;
  logic [1:0] disp_resets = '0;
  logic       core_started;
  logic       disp_started;

  assign core_started = core_resets == 2'd2;
  assign disp_started = disp_resets == 2'd2;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n && !core_started) begin
      core_resets <= core_resets + 1'b1;
    end
  end

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n && !disp_started) begin
      disp_resets <= disp_resets + 1'b1;
    end
  end

  // ==========================================================================
  // Display side
  // ==========================================================================
  // The core samples every bit of the count on its own, so the count may
  // move by one code per display clock and not at all while it is held.
  a_gray_one_step :
  assert property (@(posedge clk_disp) disable iff (!disp_started)
      side_disp_active && !side_disp_clear |=> $countones(
      sub_gray ^ $past(sub_gray)
  ) <= 1)
  else
    $error(
        "pa_out_fifo: substituted count changed %0d bits in one clock",
        $countones(
            sub_gray ^ $past(sub_gray)
        )
    );

  a_gray_frozen_while_held :
  assert property (@(posedge clk_disp) disable iff (!disp_started)
      !side_disp_active && !side_disp_clear |=> $stable(
      sub_gray
  ))
  else $error("pa_out_fifo: substituted count moved while the crossing was held");

  // ==========================================================================
  // Core side
  // ==========================================================================
  a_seen_behind_synced :
  assert property (@(posedge clk_core) disable iff (!core_started || !side_core_active)
      COUNT_W'(sub_synced - sub_seen) < HalfRange)
  else
    $error("pa_out_fifo: core count %0d overtook the synchronized count %0d", sub_seen, sub_synced);

  a_count_pulse_per_step :
  assert property (@(posedge clk_core) disable iff (!core_started || !side_core_active)
      (sub_seen != sub_synced) |=> cnt_substituted)
  else $error("pa_out_fifo: substituted quad not counted");

endmodule
