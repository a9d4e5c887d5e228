// ============================================================================
// pa_async_fifo_chk.sv : crossing and handshake checks for pa_async_fifo
// ============================================================================

module pa_async_fifo_chk #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input logic                   wclk,
    input logic                   wrst_n,
    input logic                   wvalid,
    input logic                   wready,
    input logic [      WIDTH-1:0] wdata,
    input logic [$clog2(DEPTH):0] wcount,
    input logic                   w_active,
    input logic [$clog2(DEPTH):0] wptr,
    input logic [$clog2(DEPTH):0] wptr_gray,
    input logic [$clog2(DEPTH):0] rptr_seen,
    input logic                   rclk,
    input logic                   rrst_n,
    input logic                   rvalid,
    input logic                   rready,
    input logic [      WIDTH-1:0] rdata,
    input logic                   r_active,
    input logic [$clog2(DEPTH):0] rptr,
    input logic [$clog2(DEPTH):0] rptr_gray,
    input logic [$clog2(DEPTH):0] wptr_seen,
    input logic                   ram_read,
    input logic                   empty
);

  localparam int unsigned PtrWidth = $clog2(DEPTH) + 1;

  typedef logic [PtrWidth-1:0] pointer_t;

  // Checks start once each side has seen two clocks of reset, because the
  // state before that is the random power-up state.
  logic [1:0] w_resets = '0;
  logic [1:0] r_resets = '0;
  logic       w_started;
  logic       r_started;

  assign w_started = w_resets == 2'd2;
  assign r_started = r_resets == 2'd2;

  always_ff @(posedge wclk) begin
    if (!wrst_n && !w_started) begin
      w_resets <= w_resets + 1'b1;
    end
  end

  always_ff @(posedge rclk) begin
    if (!rrst_n && !r_started) begin
      r_resets <= r_resets + 1'b1;
    end
  end

  // ==========================================================================
  // Write side
  // ==========================================================================
  a_wcount_bound :
  assert property (@(posedge wclk) disable iff (!wrst_n || !w_started) wcount <= pointer_t'(DEPTH))
  else $error("pa_async_fifo: wcount %0d above DEPTH", wcount);

  a_no_push_when_full :
  assert property (@(posedge wclk) disable iff (!w_started) !(wready && wcount == pointer_t'(DEPTH)))
  else $error("pa_async_fifo: wready while full");

  a_wready_held :
  assert property (@(posedge wclk) disable iff (!w_started) !w_active |-> !wready)
  else $error("pa_async_fifo: wready while the write side is held");

  a_wvalid_held :
  assert property (@(posedge wclk) disable iff (!wrst_n || !w_started)
      w_active && wvalid && !wready |=> !w_active || (wvalid && $stable(
      wdata
  )))
  else $error("pa_async_fifo: producer dropped or changed a word before it was taken");

  a_wptr_cleared :
  assert property (@(posedge wclk) disable iff (!w_started)
      !w_active |=> wptr == '0 && rptr_seen == '0)
  else $error("pa_async_fifo: write pointers not cleared while held");

  a_w_release_clean :
  assert property (@(posedge wclk) disable iff (!w_started) $rose(
      w_active
  ) |-> wptr == '0 && rptr_seen == '0 && wptr_gray == '0)
  else $error("pa_async_fifo: write side released with pointers set");

  // ==========================================================================
  // Read side
  // ==========================================================================
  a_rvalid_held_low :
  assert property (@(posedge rclk) disable iff (!r_started) !r_active |-> !rvalid)
  else $error("pa_async_fifo: rvalid while the read side is held");

  a_rdata_held :
  assert property (@(posedge rclk) disable iff (!rrst_n || !r_started)
      rvalid && !rready |=> !r_active || (rvalid && $stable(
      rdata
  )))
  else $error("pa_async_fifo: output word changed before it was taken");

  a_no_pop_when_empty :
  assert property (@(posedge rclk) disable iff (!r_started) !(ram_read && empty))
  else $error("pa_async_fifo: read from an empty FIFO");

  a_rcount_bound :
  assert property (@(posedge rclk) disable iff (!rrst_n || !r_started) pointer_t'(wptr_seen - rptr) <= pointer_t'(DEPTH))
  else $error("pa_async_fifo: read side sees more than DEPTH entries");

  a_rptr_cleared :
  assert property (@(posedge rclk) disable iff (!r_started)
      !r_active |=> rptr == '0 && wptr_seen == '0)
  else $error("pa_async_fifo: read pointers not cleared while held");

  a_r_release_clean :
  assert property (@(posedge rclk) disable iff (!r_started) $rose(
      r_active
  ) |-> rptr == '0 && wptr_seen == '0 && rptr_gray == '0 && !rvalid)
  else $error("pa_async_fifo: read side released with pointers set");

endmodule
