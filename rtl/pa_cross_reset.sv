// ============================================================================
// pa_cross_reset.sv : unit reset handshake for a clock crossing
// ============================================================================

module pa_cross_reset (
    input  logic a_clk,
    input  logic a_rst_n,
    output logic a_active,
    output logic a_clear,
    input  logic b_clk,
    input  logic b_rst_n,
    output logic b_active,
    output logic b_clear
);

  // A local reset sets the side's request flop, which stays set until the
  // far side echoes it back. Each side echoes the far request from its own
  // synchronizer, and a side is held while its request, the echo of its
  // request or the far request is seen. Both sides are therefore held at
  // the same time after a reset of either one, and neither is released
  // before the other has left reset. The request drops on the echo, so a
  // reset of one clock is never missed by the far side.
  //
  // a_clear and b_clear mark the cycles in which the far side is held or
  // will be from its next clock, because it has seen the request. State
  // that is sampled by the far side (gray pointers, toggles) must stay
  // frozen through a local reset and be cleared only on these cycles. A
  // jump then reaches at most the first far stage, which the hold clears.

  // ==========================================================================
  // Side A
  // ==========================================================================
  logic a_request;
  logic a_echo;
  logic a_far_request;
  logic b_request;
  logic b_echo;
  logic b_far_request;

  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_a_far_request (
      .clk  (a_clk),
      .rst_n(a_rst_n),
      .d    (b_request),
      .q    (a_far_request)
  );

  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_a_echo (
      .clk  (a_clk),
      .rst_n(a_rst_n),
      .d    (b_far_request),
      .q    (a_echo)
  );

  always_ff @(posedge a_clk) begin
    if (!a_rst_n) begin
      a_request <= 1'b1;
    end else if (a_echo) begin
      a_request <= 1'b0;
    end
  end

  always_ff @(posedge a_clk) begin
    if (!a_rst_n) begin
      a_active <= 1'b0;
    end else begin
      a_active <= !(a_request || a_echo || a_far_request);
    end
  end

  assign a_clear = (a_request && a_echo) || a_far_request;

  // ==========================================================================
  // Side B
  // ==========================================================================
  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_b_far_request (
      .clk  (b_clk),
      .rst_n(b_rst_n),
      .d    (a_request),
      .q    (b_far_request)
  );

  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_b_echo (
      .clk  (b_clk),
      .rst_n(b_rst_n),
      .d    (a_far_request),
      .q    (b_echo)
  );

  always_ff @(posedge b_clk) begin
    if (!b_rst_n) begin
      b_request <= 1'b1;
    end else if (b_echo) begin
      b_request <= 1'b0;
    end
  end

  always_ff @(posedge b_clk) begin
    if (!b_rst_n) begin
      b_active <= 1'b0;
    end else begin
      b_active <= !(b_request || b_echo || b_far_request);
    end
  end

  assign b_clear = (b_request && b_echo) || b_far_request;

endmodule
