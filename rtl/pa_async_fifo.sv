// ============================================================================
// pa_async_fifo.sv : dual-clock FIFO with gray pointers
// ============================================================================

module pa_async_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic                   wclk,
    input  logic                   wrst_n,
    input  logic                   wvalid,
    output logic                   wready,
    input  logic [      WIDTH-1:0] wdata,
    output logic [$clog2(DEPTH):0] wcount,
    output logic                   w_active,
    input  logic                   rclk,
    input  logic                   rrst_n,
    output logic                   rvalid,
    input  logic                   rready,
    output logic [      WIDTH-1:0] rdata,
    output logic                   r_active
);

  // The crossing is reset as a unit through pa_cross_reset, and wready and
  // rvalid are low while their side is held. Entries that were in the FIFO
  // when either side was reset are dropped, and none of them is read after
  // the read side has been held.

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PtrWidth = AddrWidth + 1;

  typedef logic [PtrWidth-1:0] pointer_t;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("pa_async_fifo DEPTH must be a power of two, at least 2");
  end

  logic     w_clear;
  logic     r_clear;
  logic     push;
  logic     ram_read;
  logic     empty;
  logic     out_valid;
  pointer_t wptr;
  pointer_t wptr_next;
  pointer_t wptr_seen;
  pointer_t rptr;
  pointer_t rptr_next;
  pointer_t rptr_seen;

  pa_cross_reset u_cross_reset (
      .a_clk   (wclk),
      .a_rst_n (wrst_n),
      .a_active(w_active),
      .a_clear (w_clear),
      .b_clk   (rclk),
      .b_rst_n (rrst_n),
      .b_active(r_active),
      .b_clear (r_clear)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================

  assign wcount    = wptr - rptr_seen;
  assign wready    = w_active && !wcount[AddrWidth];
  assign push      = wvalid && wready;
  assign wptr_next = wptr + pointer_t'(push);

  always_ff @(posedge wclk) begin
    if (!w_active) begin
      wptr <= '0;
    end else begin
      wptr <= wptr_next;
    end
  end

  pa_gray_sync #(
      .WIDTH (PtrWidth),
      .STAGES(2)
  ) u_wptr_sync (
      .src_clk   (wclk),
      .src_active(w_active),
      .src_clear (w_clear),
      .src_count (wptr_next),
      .dst_clk   (rclk),
      .dst_active(r_active),
      .dst_count (wptr_seen)
  );

  // ==========================================================================
  // Storage
  // ==========================================================================

  pa_ram_dc #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wclk (wclk),
      .we   (push),
      .waddr(wptr[AddrWidth-1:0]),
      .wdata(wdata),
      .rclk (rclk),
      .re   (ram_read),
      .raddr(rptr[AddrWidth-1:0]),
      .rdata(rdata)
  );

  // ==========================================================================
  // Read side
  // ==========================================================================

  assign empty     = wptr_seen == rptr;
  assign ram_read  = r_active && !empty && (!out_valid || rready);
  assign rptr_next = rptr + pointer_t'(ram_read);
  assign rvalid    = r_active && out_valid;

  always_ff @(posedge rclk) begin
    if (!r_active) begin
      rptr <= '0;
    end else begin
      rptr <= rptr_next;
    end
  end

  pa_gray_sync #(
      .WIDTH (PtrWidth),
      .STAGES(2)
  ) u_rptr_sync (
      .src_clk   (rclk),
      .src_active(r_active),
      .src_clear (r_clear),
      .src_count (rptr_next),
      .dst_clk   (wclk),
      .dst_active(w_active),
      .dst_count (rptr_seen)
  );

  // rdata is the RAM output, which holds between reads.
  always_ff @(posedge rclk) begin
    if (!r_active) begin
      out_valid <= 1'b0;
    end else if (ram_read) begin
      out_valid <= 1'b1;
    end else if (rready) begin
      out_valid <= 1'b0;
    end
  end

endmodule
