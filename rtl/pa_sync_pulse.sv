// ============================================================================
// pa_sync_pulse.sv : single-pulse crossing with unit reset
// ============================================================================

module pa_sync_pulse (
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse,
    output logic src_busy,
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse
);

  // The crossing is reset as a unit through pa_cross_reset. While either
  // side is held, src_pulse is ignored and dst_pulse stays low. The source
  // toggle is sampled by the far side, so it is frozen through a local
  // reset and cleared only in the clear cycles of the handshake. The
  // destination edge detector restarts from zero with its synchronizer,
  // which keeps the clear from showing up as a pulse.
  //
  // A pulse is accepted only when src_busy is low. src_busy stays high
  // from an accepted pulse until its toggle has come back to the source.

  logic src_active;
  logic src_clear;
  logic dst_active;
  logic dst_clear;

  pa_cross_reset u_cross_reset (
      .a_clk   (src_clk),
      .a_rst_n (src_rst_n),
      .a_active(src_active),
      .a_clear (src_clear),
      .b_clk   (dst_clk),
      .b_rst_n (dst_rst_n),
      .b_active(dst_active),
      .b_clear (dst_clear)
  );

  // ==========================================================================
  // Source toggle and return path
  // ==========================================================================
  logic src_toggle;
  logic src_returned;
  logic dst_toggle;
  logic dst_seen;
  logic pulse_pending;

  assign src_busy = src_active && (src_toggle != src_returned);

  always_ff @(posedge src_clk) begin
    if (src_clear) begin
      src_toggle <= 1'b0;
    end else if (src_active && src_pulse && !src_busy) begin
      src_toggle <= !src_toggle;
    end
  end

  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_src_return (
      .clk  (src_clk),
      .rst_n(src_active),
      .d    (dst_seen),
      .q    (src_returned)
  );

  // ==========================================================================
  // Destination edge detect
  // ==========================================================================
  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_dst_toggle (
      .clk  (dst_clk),
      .rst_n(dst_active),
      .d    (src_toggle),
      .q    (dst_toggle)
  );

  // dst_seen is sampled by the source, so it follows the same freeze rule.
  always_ff @(posedge dst_clk) begin
    if (dst_clear) begin
      dst_seen <= 1'b0;
    end else if (dst_active) begin
      dst_seen <= dst_toggle;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_active) begin
      pulse_pending <= 1'b0;
    end else begin
      pulse_pending <= dst_toggle != dst_seen;
    end
  end

  assign dst_pulse = pulse_pending && dst_active;

endmodule
