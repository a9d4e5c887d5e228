// ============================================================================
// pa_cross_reset_chk.sv : hold and release checks for one crossing side
// ============================================================================

module pa_cross_reset_chk (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic clear,
    input logic request,
    input logic echo,
    input logic far_request
);

  // Checks start once the side has seen two clocks of reset, because the
  // state before that is the random power-up state.
  logic [1:0] resets = '0;
  logic       started;

  assign started = resets == 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n && !started) begin
      resets <= resets + 1'b1;
    end
  end

  a_held_in_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> !active)
  else $error("pa_cross_reset: side active the clock after its own reset");

  a_held_for_far :
  assert property (@(posedge clk) disable iff (!started) far_request |=> !active)
  else $error("pa_cross_reset: side active while the far side requests a hold");

  a_request_until_echo :
  assert property (@(posedge clk) disable iff (!started) rst_n && request && !echo |=> request)
  else $error("pa_cross_reset: request dropped before its echo");

  a_clear_while_held :
  assert property (@(posedge clk) disable iff (!started) clear |=> !active)
  else $error("pa_cross_reset: crossing state cleared while the side is not held");

  a_release_quiet :
  assert property (@(posedge clk) disable iff (!started) $rose(
      active
  ) |-> $past(
      !request && !echo && !far_request
  ))
  else $error("pa_cross_reset: side released with a request or echo pending");

endmodule
