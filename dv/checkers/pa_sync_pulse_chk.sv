// ============================================================================
// pa_sync_pulse_chk.sv : pulse spacing and reset checks for pa_sync_pulse
// ============================================================================

module pa_sync_pulse_chk (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_pulse,
    input logic src_busy,
    input logic src_active,
    input logic src_toggle,
    input logic src_returned,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_pulse,
    input logic dst_active,
    input logic dst_toggle,
    input logic dst_seen
);

  // Checks start once each side has seen two clocks of reset, because the
  // state before that is the random power-up state.
  logic        [1:0] src_resets = '0;
  logic        [1:0] dst_resets = '0;
  logic              src_started;
  logic              dst_started;
  int unsigned       accepted = 0;
  int unsigned       delivered = 0;

  assign src_started = src_resets == 2'd2;
  assign dst_started = dst_resets == 2'd2;

  always_ff @(posedge src_clk) begin
    if (!src_rst_n && !src_started) begin
      src_resets <= src_resets + 1'b1;
    end
    if (src_started && src_active && src_pulse && !src_busy) begin
      accepted <= accepted + 1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n && !dst_started) begin
      dst_resets <= dst_resets + 1'b1;
    end
    if (dst_started && dst_pulse) begin
      delivered <= delivered + 1;
    end
  end

  // ==========================================================================
  // Source side
  // ==========================================================================
  a_no_pulse_while_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_started) !(src_pulse && src_busy))
  else $error("pa_sync_pulse: source pulse closer than the round trip");

  a_toggle_frozen_in_reset :
  assert property (@(posedge src_clk) disable iff (!src_started) !src_rst_n |-> ##2 $stable(
      src_toggle
  ))
  else $error("pa_sync_pulse: source toggle moved during source reset");

  a_src_release_clean :
  assert property (@(posedge src_clk) disable iff (!src_started) $rose(
      src_active
  ) |-> !src_toggle && !src_returned)
  else $error("pa_sync_pulse: source released with its toggle set");

  // ==========================================================================
  // Destination side
  // ==========================================================================
  a_no_pulse_while_held :
  assert property (@(posedge dst_clk) disable iff (!dst_started) dst_pulse |-> dst_active)
  else $error("pa_sync_pulse: pulse while the destination is held");

  a_single_cycle :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_started) dst_pulse |=> !dst_pulse)
  else $error("pa_sync_pulse: pulse longer than one clock");

  a_dst_release_clean :
  assert property (@(posedge dst_clk) disable iff (!dst_started) $rose(
      dst_active
  ) |-> !dst_toggle && !dst_seen && !dst_pulse)
  else $error("pa_sync_pulse: destination released with its detector set");

  a_no_extra_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_started) delivered <= accepted)
  else $error("pa_sync_pulse: %0d pulses delivered for %0d accepted", delivered, accepted);

endmodule
