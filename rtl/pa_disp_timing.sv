// ============================================================================
// pa_disp_timing.sv : display timing and frame and slice events
// ============================================================================

module pa_disp_timing
  import pa_pkg::*;
(
    input logic clk_disp,
    input logic rst_disp_n,
    input logic clk_core,
    input logic rst_core_n,

    // Core registers
    input logic      disp_en,
    input disp_cfg_t disp_cfg,

    // Display domain
    pa_disp_if.timing disp,

    // Core domain
    output logic                   core_frame_start,
    output logic [FRAME_NUM_W-1:0] core_frame_num,
    output logic                   core_slice_latch,
    output logic [    SLICE_W-1:0] core_slice,
    output logic                   core_running,
    output logic                   core_disp_in_reset
);

  typedef struct packed {
    logic                   frame_start;
    logic                   slice_latch;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [SLICE_W-1:0]     slice;
  } event_t;

  localparam int unsigned EventDepth = 4;
  localparam int unsigned LineCountW = OUT_Y_W + 1;

  // ==========================================================================
  // Derived timing
  // ==========================================================================
  logic      [ VTOT_W-1:0] blank_lines;
  logic      [ HTOT_W-1:0] last_clock;
  logic      [ VTOT_W-1:0] last_line;
  logic      [ HTOT_W-1:0] last_active;
  logic      [ HTOT_W-1:0] latch_clock;
  logic      [ VTOT_W-1:0] latch_back;
  logic      [ LEAD_W-1:0] line_lead;
  logic                    running;
  logic      [OUT_Y_W-1:0] active_lines;
  disp_cfg_t               cfg;

  assign line_lead = LEAD_W'(cfg.htot);

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n) begin
      blank_lines  <= '0;
      last_clock   <= '0;
      last_line    <= '0;
      last_active  <= '0;
      latch_clock  <= '0;
      latch_back   <= '0;
      active_lines <= '0;
    end else if (!running) begin
      active_lines <= cfg.vact;
      blank_lines  <= cfg.vtot - cfg.vact;
      last_clock   <= cfg.htot - 1'b1;
      last_line    <= cfg.vtot - 1'b1;
      last_active  <= HTOT_W'(cfg.hact) - 1'b1;
      if (cfg.latch_lead <= line_lead) begin
        latch_clock <= HTOT_W'(line_lead - cfg.latch_lead);
        latch_back  <= VTOT_W'(1);
      end else begin
        latch_clock <= HTOT_W'({line_lead, 1'b0} - cfg.latch_lead);
        latch_back  <= VTOT_W'(2);
      end
    end
  end

  // ==========================================================================
  // Enable
  // ==========================================================================
  logic enable_sync;
  logic event_active;
  logic start_allowed;

  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_enable_sync (
      .clk  (clk_disp),
      .rst_n(rst_disp_n),
      .d    (disp_en),
      .q    (enable_sync)
  );

  // The timing waits for the event crossing, so the core never misses the
  // frame start that follows a reset of either domain.
  assign start_allowed = enable_sync && event_active;

  // The timing registers are written only while DISP_EN is clear, so they
  // are captured without synchronization until the clock before the timing
  // starts, and the derived timing follows one clock later. The capture is
  // held while the timing runs, because a core reset returns the registers
  // to their reset values before the timing has seen DISP_EN fall.
  pa_sync_bus #(
      .WIDTH      ($bits(disp_cfg_t)),
      .RESET_VALUE('0)
  ) u_cfg_sync (
      .dst_clk  (clk_disp),
      .dst_rst_n(rst_disp_n),
      .dst_load (!start_allowed),
      .src_data (disp_cfg),
      .dst_data (cfg)
  );

  // ==========================================================================
  // Position counters
  // ==========================================================================
  logic [HTOT_W-1:0] hcount;
  logic [VTOT_W-1:0] vcount;

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n || !start_allowed) begin
      running <= 1'b0;
      hcount  <= '0;
      vcount  <= '0;
    end else begin
      running <= 1'b1;
      if (running) begin
        if (hcount == last_clock) begin
          hcount <= '0;
          vcount <= (vcount == last_line) ? '0 : vcount + 1'b1;
        end else begin
          hcount <= hcount + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Line decode
  // ==========================================================================
  logic frame_start_now;
  logic active_now;
  logic sof_now;
  logic sol_now;
  logic eol_now;

  assign frame_start_now = running && (hcount == '0) && (vcount == '0);
  assign active_now      = running && (vcount >= blank_lines) && (hcount <= last_active);
  assign sol_now         = active_now && (hcount == '0);
  assign sof_now         = sol_now && (vcount == blank_lines);
  assign eol_now         = active_now && (hcount == last_active);

  // ==========================================================================
  // Slice latch
  // ==========================================================================
  logic                  latch_armed;
  logic                  latch_now;
  logic [    VTOT_W-1:0] latch_line;
  logic [   SLICE_W-1:0] latch_slice;
  logic [LineCountW-1:0] slice_first;
  logic [LineCountW-1:0] slice_next_first;

  assign latch_now = running && latch_armed && (vcount == latch_line) && (hcount == latch_clock);
  assign slice_next_first = slice_first + LineCountW'(SLICE_LINES);

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n || !running) begin
      latch_armed <= 1'b0;
      latch_line  <= '0;
      latch_slice <= '0;
      slice_first <= '0;
    end else if (frame_start_now) begin
      latch_armed <= 1'b1;
      latch_line  <= blank_lines - latch_back;
      latch_slice <= '0;
      slice_first <= '0;
    end else if (latch_now) begin
      latch_armed <= slice_next_first < LineCountW'(active_lines);
      latch_line  <= latch_line + VTOT_W'(SLICE_LINES);
      latch_slice <= latch_slice + 1'b1;
      slice_first <= slice_next_first;
    end
  end

  // ==========================================================================
  // Display outputs
  // ==========================================================================
  logic   [FRAME_NUM_W-1:0] frame_num;
  logic                     event_valid;
  event_t                   event_word;

  // The frame number resets to its last value, so the first frame after a
  // display reset is frame 0.
  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n) begin
      frame_num        <= '1;
      disp.running     <= 1'b0;
      disp.frame_start <= 1'b0;
      disp.active      <= 1'b0;
      disp.sof         <= 1'b0;
      disp.sol         <= 1'b0;
      disp.eol         <= 1'b0;
      event_valid      <= 1'b0;
      event_word       <= '0;
    end else begin
      if (frame_start_now) begin
        frame_num <= frame_num + 1'b1;
      end
      disp.running <= running;
      disp.frame_start <= frame_start_now;
      disp.active <= active_now;
      disp.sof <= sof_now;
      disp.sol <= sol_now;
      disp.eol <= eol_now;
      event_valid <= frame_start_now || latch_now;
      event_word <= '{
          frame_start: frame_start_now,
          slice_latch: latch_now,
          frame_num: frame_start_now ? frame_num + 1'b1 : frame_num,
          slice: latch_slice
      };
    end
  end

  assign disp.frame_num = frame_num;

  // ==========================================================================
  // Event crossing
  // ==========================================================================
  logic                          event_wready;
  logic   [$clog2(EventDepth):0] event_wcount;
  logic                          event_rvalid;
  event_t                        event_rdata;
  logic                          event_r_active;

  // Events are at least a slice apart, so the FIFO never fills, and an event
  // offered while the crossing is held is dropped with the frame it belongs to.
  pa_async_fifo #(
      .DEPTH(EventDepth),
      .WIDTH($bits(event_t))
  ) u_event_fifo (
      .wclk    (clk_disp),
      .wrst_n  (rst_disp_n),
      .wvalid  (event_valid),
      .wready  (event_wready),
      .wdata   (event_word),
      .wcount  (event_wcount),
      .w_active(event_active),
      .rclk    (clk_core),
      .rrst_n  (rst_core_n),
      .rvalid  (event_rvalid),
      .rready  (1'b1),
      .rdata   (event_rdata),
      .r_active(event_r_active)
  );

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      core_frame_start <= 1'b0;
      core_slice_latch <= 1'b0;
      core_frame_num   <= '0;
      core_slice       <= '0;
    end else begin
      core_frame_start <= event_rvalid && event_rdata.frame_start;
      core_slice_latch <= event_rvalid && event_rdata.slice_latch;
      if (event_rvalid) begin
        core_frame_num <= event_rdata.frame_num;
        core_slice     <= event_rdata.slice;
      end
    end
  end

  // ==========================================================================
  // Status into the core
  // ==========================================================================
  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_running_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (running),
      .q    (core_running)
  );

  pa_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_disp_reset_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (!rst_disp_n),
      .q    (core_disp_in_reset)
  );

  // verilator lint_off UNUSEDSIGNAL
  // The event FIFO never fills and its read side is always ready.
  logic unused_event_status;
  assign unused_event_status = ^{event_wready, event_wcount, event_r_active};
  // verilator lint_on UNUSEDSIGNAL

endmodule
