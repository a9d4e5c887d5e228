// ============================================================================
// pa_out_fifo.sv : dual-clock output FIFO and underflow handling
// ============================================================================

module pa_out_fifo
  import pa_pkg::*;
#(
    parameter int unsigned DEPTH = 512
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_disp,
    input logic rst_disp_n,

    // Core domain
           pa_out_if.dst    in,
           pa_frame_if.unit frame,
    input  logic            eye_en,
    input  logic            cfg_load,
    input  rgb_t            fallback_color,
    output logic            line_done,
    output logic            underflow,
    output logic            cnt_substituted,

    // Display domain
    pa_disp_if.sink  disp,
    pa_stream_if.src stream
);

  localparam int unsigned SubCountW = 10;

  typedef logic [SubCountW-1:0] sub_count_t;

  // ==========================================================================
  // Write side
  // ==========================================================================
  logic                        wvalid;
  logic                        wready;
  out_quad_t                   wdata;
  logic      [$clog2(DEPTH):0] wcount;
  logic                        w_active;
  logic                        stuck;
  logic                        held;
  logic                        hold_now;
  out_quad_t                   stuck_data;

  // Quads offered during an abort are taken and dropped. A quad that was
  // offered and not taken when the abort rose is still written, because an
  // offer to the FIFO may not be withdrawn. It belongs to the aborted frame,
  // so the display either shows it in sequence or discards it.
  assign hold_now  = held || (frame.abort && stuck);
  assign wvalid    = hold_now || (in.valid && !frame.abort);
  assign wdata     = hold_now ? stuck_data : in.data;
  assign in.ready  = hold_now ? frame.abort : (frame.abort || wready);
  assign line_done = in.valid && in.data.eol && wready && !frame.abort && !hold_now;

  always_ff @(posedge clk_core) begin
    if (!w_active) begin
      stuck <= 1'b0;
      held  <= 1'b0;
    end else begin
      stuck <= wvalid && !wready;
      held  <= hold_now && !wready;
    end
  end

  always_ff @(posedge clk_core) begin
    if (wvalid && !wready) begin
      stuck_data <= wdata;
    end
  end

  // ==========================================================================
  // Crossing
  // ==========================================================================
  logic      rvalid;
  logic      rready;
  out_quad_t head;
  logic      r_active;

  pa_async_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(out_quad_t))
  ) u_fifo (
      .wclk    (clk_core),
      .wrst_n  (rst_core_n),
      .wvalid  (wvalid),
      .wready  (wready),
      .wdata   (wdata),
      .wcount  (wcount),
      .w_active(w_active),
      .rclk    (clk_disp),
      .rrst_n  (rst_disp_n),
      .rvalid  (rvalid),
      .rready  (rready),
      .rdata   (head),
      .r_active(r_active)
  );

  // ==========================================================================
  // Core state into the display domain
  // ==========================================================================
  logic eye_en_disp;
  logic fallback_load;
  logic fallback_busy;
  rgb_t fallback_disp;

  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_eye_en_sync (
      .clk  (clk_disp),
      .rst_n(rst_disp_n),
      .d    (eye_en),
      .q    (eye_en_disp)
  );

  // The active fallback color changes only in the core's swap cycle, one
  // clock before cfg_load. The load pulse reaches the display two or more
  // display clocks later, when the bus has long settled, and the color is
  // sampled only then. The first active line is at least three lines after
  // the frame start, so the new color is in place before it can be used.
  pa_sync_pulse u_fallback_load (
      .src_clk  (clk_core),
      .src_rst_n(rst_core_n),
      .src_pulse(cfg_load),
      .src_busy (fallback_busy),
      .dst_clk  (clk_disp),
      .dst_rst_n(rst_disp_n),
      .dst_pulse(fallback_load)
  );

  pa_sync_bus #(
      .WIDTH      ($bits(rgb_t)),
      .RESET_VALUE('0)
  ) u_fallback_sync (
      .dst_clk  (clk_disp),
      .dst_rst_n(rst_disp_n),
      .dst_load (fallback_load),
      .src_data (fallback_color),
      .dst_data (fallback_disp)
  );

  // ==========================================================================
  // Display rules
  // ==========================================================================
  logic streaming;
  logic failed;
  logic idle;
  logic head_current;
  logic take_head;
  logic underflow_now;
  logic substitute;

  assign idle         = !disp.running || !r_active;
  assign head_current = rvalid && (head.frame == disp.frame_num);

  always_comb begin
    rready        = 1'b0;
    take_head     = 1'b0;
    underflow_now = 1'b0;
    if (idle || !streaming || failed) begin
      rready = 1'b1;
    end else if (!head_current) begin
      rready        = 1'b1;
      underflow_now = disp.active;
    end else if (disp.active) begin
      if (disp.sof && !head.sof) begin
        underflow_now = 1'b1;
      end else begin
        rready    = 1'b1;
        take_head = 1'b1;
      end
    end
  end

  assign substitute = !idle && streaming && disp.active && (failed || underflow_now);

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n) begin
      streaming <= 1'b0;
      failed    <= 1'b0;
    end else if (idle) begin
      streaming <= 1'b0;
      failed    <= 1'b0;
    end else if (disp.frame_start) begin
      streaming <= eye_en_disp;
      failed    <= 1'b0;
    end else if (underflow_now && streaming) begin
      failed <= 1'b1;
    end
  end

  // ==========================================================================
  // Stream outputs
  // ==========================================================================
  logic stream_valid;
  logic stream_sof;
  logic stream_sol;
  logic stream_eol;

  // Gated by the reset itself, so that the stream is idle from the first
  // clock of a display reset, as arvalid and pready are in a core reset.
  assign stream.valid = stream_valid && rst_disp_n;
  assign stream.sof   = stream_sof && rst_disp_n;
  assign stream.sol   = stream_sol && rst_disp_n;
  assign stream.eol   = stream_eol && rst_disp_n;

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n) begin
      stream_valid <= 1'b0;
      stream_sof   <= 1'b0;
      stream_sol   <= 1'b0;
      stream_eol   <= 1'b0;
      stream.data  <= '0;
    end else begin
      stream_valid <= take_head || substitute;
      stream_sof   <= (take_head || substitute) && disp.sof;
      stream_sol   <= (take_head || substitute) && disp.sol;
      stream_eol   <= (take_head || substitute) && disp.eol;
      if (take_head) begin
        stream.data <= head.pix;
      end else if (substitute) begin
        stream.data <= {QUAD_PIX{fallback_disp}};
      end
    end
  end

  // ==========================================================================
  // Underflow back into the core
  // ==========================================================================
  logic underflow_busy;
  logic side_core_active;
  logic side_core_clear;
  logic side_disp_active;
  logic side_disp_clear;

  pa_sync_pulse u_underflow (
      .src_clk  (clk_disp),
      .src_rst_n(rst_disp_n),
      .src_pulse(underflow_now),
      .src_busy (underflow_busy),
      .dst_clk  (clk_core),
      .dst_rst_n(rst_core_n),
      .dst_pulse(underflow)
  );

  // Substituted quad count
  pa_cross_reset u_side_reset (
      .a_clk   (clk_core),
      .a_rst_n (rst_core_n),
      .a_active(side_core_active),
      .a_clear (side_core_clear),
      .b_clk   (clk_disp),
      .b_rst_n (rst_disp_n),
      .b_active(side_disp_active),
      .b_clear (side_disp_clear)
  );

  sub_count_t sub_count;
  sub_count_t sub_count_next;
  sub_count_t sub_synced;
  sub_count_t sub_seen;

  assign sub_count_next = sub_count + sub_count_t'(substitute);

  always_ff @(posedge clk_disp) begin
    if (!side_disp_active) begin
      sub_count <= '0;
    end else begin
      sub_count <= sub_count_next;
    end
  end

  pa_gray_sync #(
      .WIDTH (SubCountW),
      .STAGES(2)
  ) u_sub_sync (
      .src_clk   (clk_disp),
      .src_active(side_disp_active),
      .src_clear (side_disp_clear),
      .src_count (sub_count_next),
      .dst_clk   (clk_core),
      .dst_active(side_core_active),
      .dst_count (sub_synced)
  );

  // The core clock is the faster one, so stepping one quad per clock keeps
  // up with the display and a burst is never lost.
  assign cnt_substituted = sub_seen != sub_synced;

  always_ff @(posedge clk_core) begin
    if (!side_core_active) begin
      sub_seen <= '0;
    end else if (cnt_substituted) begin
      sub_seen <= sub_seen + 1'b1;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Pulses are a frame apart, and the entry count is not needed here.
  logic unused_status;
  assign unused_status = ^{fallback_busy, underflow_busy, wcount, side_core_clear, head.eol,
                           frame.flush, frame.run, frame.frame};
  // verilator lint_on UNUSEDSIGNAL

endmodule
