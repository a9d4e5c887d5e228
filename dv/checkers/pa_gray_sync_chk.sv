// ============================================================================
// pa_gray_sync_chk.sv : step and order checks for pa_gray_sync
// ============================================================================

module pa_gray_sync_chk #(
    parameter int unsigned WIDTH  = 4,
    parameter int unsigned STAGES = 2
) (
    input logic             src_clk,
    input logic             src_active,
    input logic             src_clear,
    input logic [WIDTH-1:0] src_count,
    input logic [WIDTH-1:0] gray,
    input logic             dst_clk,
    input logic             dst_active,
    input logic [WIDTH-1:0] dst_count
);

  typedef logic [WIDTH-1:0] count_t;

  // A full FIFO moves its write pointer a whole depth, half the pointer
  // range, ahead of what the read side has seen, so a step of exactly half
  // the range is legal.
  localparam count_t HalfRange = count_t'(1) << (WIDTH - 1);
  localparam int unsigned Latency = STAGES + 1;

  function automatic count_t from_gray(count_t value);
    count_t result;
    result[WIDTH-1] = value[WIDTH-1];
    for (int i = WIDTH - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // Checks start once each side has been held for two clocks, because the
  // state before that is the random power-up state.
  logic [1:0] src_holds = '0;
  logic [1:0] dst_holds = '0;
  logic       src_started;
  logic       dst_started;

  assign src_started = src_holds == 2'd2;
  assign dst_started = dst_holds == 2'd2;

  always_ff @(posedge src_clk) begin
    if (!src_active && !src_started) begin
      src_holds <= src_holds + 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_active && !dst_started) begin
      dst_holds <= dst_holds + 1'b1;
    end
  end

  // ==========================================================================
  // Source side
  // ==========================================================================
  a_count_step :
  assert property (@(posedge src_clk) disable iff (!src_started)
      src_active |=> !src_active || count_t'(src_count - $past(
      src_count
  )) <= count_t'(1))
  else $error("pa_gray_sync: source count moved from %0d to %0d", $past(src_count), src_count);

  a_gray_one_bit :
  assert property (@(posedge src_clk) disable iff (!src_started) !src_clear |=> $onehot0(
      gray ^ $past(gray)
  ))
  else $error("pa_gray_sync: gray value changed %0d bits", $countones(gray ^ $past(gray)));

  a_gray_frozen_while_held :
  assert property (@(posedge src_clk) disable iff (!src_started)
      !src_active && !src_clear |=> $stable(
      gray
  ))
  else $error("pa_gray_sync: gray value moved while the source was held");

  // ==========================================================================
  // Destination side
  // ==========================================================================
  // The gray value is sampled here without a synchronizer, which only the
  // simulation may do. There the synchronizer is an exact delay line, so
  // the output must equal the gray value of Latency clocks before.
  count_t [Latency-1:0] gray_history;
  logic   [Latency-1:0] active_history;

  always_ff @(posedge dst_clk) begin
    gray_history   <= {gray_history[Latency-2:0], gray};
    active_history <= {active_history[Latency-2:0], dst_active};
  end

  a_cleared_while_held :
  assert property (@(posedge dst_clk) disable iff (!dst_started) !dst_active |=> dst_count == '0)
  else $error("pa_gray_sync: destination count %0d while held", dst_count);

  a_never_backwards :
  assert property (@(posedge dst_clk) disable iff (!dst_started)
      dst_active |=> count_t'(dst_count - $past(
      dst_count
  )) <= HalfRange)
  else
    $error(
        "pa_gray_sync: destination count went back from %0d to %0d", $past(dst_count), dst_count
    );

  a_follows_source :
  assert property (@(posedge dst_clk) disable iff (!dst_started || !src_started)
      &active_history |-> dst_count == from_gray(
      gray_history[Latency-1]
  ))
  else
    $error(
        "pa_gray_sync: destination count %0d, source count %0d",
        dst_count,
        from_gray(
            gray_history[Latency-1]
        )
    );

endmodule
