// ============================================================================
// pa_fifo_chk.sv : protocol and occupancy checks for pa_fifo
// ============================================================================

module pa_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("pa_fifo: count %0d above DEPTH %0d", count, DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_ready && count == DEPTH))
  else $error("pa_fifo: in_ready while full");

  a_valid_tracks_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0))
  else $error("pa_fifo: out_valid %0b with count %0d", out_valid, count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("pa_fifo: count moved from %0d to %0d", $past(count), count);

  // ==========================================================================
  // Flush and reset
  // ==========================================================================
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == 0 && !out_valid)
  else $error("pa_fifo: not empty after flush");

  a_no_accept_in_flush :
  assert property (@(posedge clk) flush |-> !in_ready)
  else $error("pa_fifo: in_ready during flush");

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("pa_fifo: in_ready during reset");

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ))
  else $error("pa_fifo: output word changed before it was taken");

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready && !flush |=> flush || (in_valid && $stable(
      in_data
  )))
  else $error("pa_fifo: producer dropped or changed a word before it was taken");

endmodule
