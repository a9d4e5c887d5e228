// ============================================================================
// tb_sync.sv : synchronizer wrapper tests with unit resets
// ============================================================================

module tb_sync;

  localparam int NumPhases = 6;
  localparam int EventsPerPhase = 12;
  localparam longint WatchdogCycles = 2_000_000;

  // Clock half periods in ps for each phase, source then destination.
  localparam int SourceHalf[NumPhases] = '{1562, 2155, 1562, 6667, 1562, 1000};
  localparam int DestinationHalf[NumPhases] = '{2155, 1562, 6667, 1562, 1563, 1000};

  // Pulses are alike, so each entry only records whether the destination
  // was active when the source accepted it.
  typedef struct {bit destination_active;} pulse_t;

  logic        src_clk = 1'b0;
  logic        dst_clk = 1'b0;
  int          source_half = 1562;
  int          destination_half = 2155;
  logic        src_rst_n;
  logic        src_pulse;
  logic        src_busy;
  logic        dst_rst_n;
  logic        dst_pulse;

  pulse_t      expected                     [$];
  int unsigned source_holds = 0;
  int unsigned destination_holds = 0;
  logic        src_active_seen = 1'b0;
  logic        dst_active_seen = 1'b0;
  int unsigned pulses_accepted = 0;
  int unsigned pulses_delivered = 0;
  int unsigned pulses_dropped = 0;
  int unsigned pulses_ignored = 0;
  int unsigned reset_events = 0;

  int          source_reset_cycles = 0;
  int          destination_reset_cycles = 0;
  bit          send_enable = 1'b0;
  int unsigned pulse_percent = 50;
  longint      watchdog = 0;
  bit          monitor_enable = 1'b0;

  always #(source_half) src_clk = !src_clk;
  always #(destination_half) dst_clk = !dst_clk;

  pa_sync_pulse u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  // ==========================================================================
  // Source driver
  // ==========================================================================
  initial begin
    src_rst_n = 1'b0;
    src_pulse = 1'b0;
    forever begin
      @(posedge src_clk);
      watchdog <= watchdog + 1;
      if (watchdog > WatchdogCycles) begin
        $fatal(1, "tb_sync: watchdog expired");
      end
      if (source_reset_cycles > 0) begin
        source_reset_cycles <= source_reset_cycles - 1;
        src_rst_n           <= 1'b0;
        src_pulse           <= 1'b0;
      end else if (!src_rst_n) begin
        // First cycle out of reset always pulses, and the pulse must be ignored.
        src_rst_n <= 1'b1;
        src_pulse <= send_enable;
      end else begin
        src_pulse <= send_enable && !src_busy && !src_pulse && ($urandom_range(99) < pulse_percent);
      end
    end
  end

  // ==========================================================================
  // Destination driver
  // ==========================================================================
  initial begin
    dst_rst_n = 1'b0;
    forever begin
      @(posedge dst_clk);
      if (destination_reset_cycles > 0) begin
        destination_reset_cycles <= destination_reset_cycles - 1;
        dst_rst_n                <= 1'b0;
      end else begin
        dst_rst_n <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Every pulse still queued when the destination is held is lost. A pulse
  // that the source accepts while the destination is held is lost too if
  // the source is held afterwards, because the destination was going into
  // reset rather than coming out of it.
  always @(posedge src_clk) begin
    src_active_seen <= u_dut.src_active;
    if (src_active_seen && !u_dut.src_active) begin
      source_holds <= source_holds + 1;
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (!expected[i].destination_active) begin
          expected.delete(i);
          pulses_dropped++;
        end
      end
    end
    if (monitor_enable && src_pulse) begin
      if (u_dut.src_active) begin
        expected.push_back('{u_dut.dst_active});
        pulses_accepted <= pulses_accepted + 1;
      end else begin
        pulses_ignored <= pulses_ignored + 1;
      end
    end
  end

  always @(posedge dst_clk) begin
    dst_active_seen <= u_dut.dst_active;
    if (monitor_enable && dst_pulse) begin
      if (expected.size() == 0) begin
        $fatal(1, "tb_sync: destination pulse with no pulse accepted");
      end
      void'(expected.pop_front());
      pulses_delivered++;
    end
    if (dst_active_seen && !u_dut.dst_active) begin
      destination_holds <= destination_holds + 1;
      pulses_dropped += expected.size();
      expected.delete();
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic wait_active(int limit);
    int cycles = 0;
    while (!(u_dut.src_active && u_dut.dst_active)) begin
      @(posedge src_clk);
      cycles++;
      if (cycles > limit) begin
        $fatal(1, "tb_sync: crossing not active %0d cycles after reset", limit);
      end
    end
  endtask

  task automatic unit_reset(int kind);
    int unsigned source_before = source_holds;
    int unsigned destination_before = destination_holds;
    int          source_length = $urandom_range(1, 24);
    int          destination_length = $urandom_range(1, 24);
    wait_active(400);
    reset_events++;
    case (kind)
      0: source_reset_cycles = source_length;
      1: destination_reset_cycles = destination_length;
      2: begin
        source_reset_cycles      = source_length;
        destination_reset_cycles = destination_length;
      end
      default: begin
        destination_reset_cycles = destination_length;
        repeat ($urandom_range(1, 6)) @(posedge dst_clk);
        source_reset_cycles = source_length;
      end
    endcase
    for (
        int cycles = 0;
        source_holds == source_before || destination_holds == destination_before;
        cycles++
    ) begin
      @(posedge src_clk);
      if (cycles > 400) begin
        $fatal(1, "tb_sync: reset kind %0d did not hold both sides", kind);
      end
    end
    wait (source_reset_cycles == 0 && destination_reset_cycles == 0 && src_rst_n && dst_rst_n);
    wait_active(400);
  endtask

  task automatic drain();
    send_enable  = 1'b0;
    count_enable = 1'b0;
    repeat (64) @(posedge src_clk);
    repeat (64) @(posedge dst_clk);
    if (expected.size() != 0) begin
      $fatal(1, "tb_sync: %0d accepted pulses never delivered", expected.size());
    end
    if (destination_count != source_count) begin
      $fatal(1, "tb_sync: gray count settled at %0d, source at %0d", destination_count,
             source_count);
    end
  endtask

  // ==========================================================================
  // Synchronizer chain depth
  // ==========================================================================
  logic       bit_rst_n;
  logic       bit_d;
  logic       bit_q;
  logic [2:0] bit_history;

  pa_sync_bit #(
      .STAGES     (3),
      .RESET_VALUE(1'b1)
  ) u_sync_bit (
      .clk  (dst_clk),
      .rst_n(bit_rst_n),
      .d    (bit_d),
      .q    (bit_q)
  );

  initial begin
    bit_rst_n = 1'b0;
    bit_d     = 1'b0;
    repeat (2) @(posedge dst_clk);
    if (bit_q !== 1'b1) begin
      $fatal(1, "tb_sync: pa_sync_bit reset value %b", bit_q);
    end
    bit_rst_n <= 1'b1;
    for (int i = 0; i < 200; i++) begin
      @(posedge dst_clk);
      bit_d       <= $urandom_range(1);
      bit_history <= {bit_history[1:0], bit_d};
      if (i > 4 && bit_q !== bit_history[2]) begin
        $fatal(1, "tb_sync: pa_sync_bit output %b, expected %b", bit_q, bit_history[2]);
      end
    end
  end

  // ==========================================================================
  // Gray counter crossing
  // ==========================================================================
  // A second crossing on the same clocks and resets carries a counter that
  // steps at random. The destination must follow what the source has
  // published, never move back and never get ahead of it.
  localparam int CountWidth = 6;
  localparam int CountHalf = 1 << (CountWidth - 1);
  localparam int CountLag = 4;

  typedef logic [CountWidth-1:0] count_t;

  logic                       gray_src_active;
  logic                       gray_src_clear;
  logic                       gray_dst_active;
  logic                       gray_dst_clear;
  count_t                     source_count;
  count_t                     source_count_next;
  count_t                     published;
  count_t                     destination_count;
  count_t                     destination_prev;
  logic                       destination_prev_valid = 1'b0;
  count_t                     published_history             [CountLag];
  logic        [CountLag-1:0] active_history = '0;
  int unsigned                count_steps = 0;
  int unsigned                count_moves = 0;
  bit                         count_enable = 1'b0;
  logic                       count_step = 1'b0;

  pa_cross_reset u_gray_reset (
      .a_clk   (src_clk),
      .a_rst_n (src_rst_n),
      .a_active(gray_src_active),
      .a_clear (gray_src_clear),
      .b_clk   (dst_clk),
      .b_rst_n (dst_rst_n),
      .b_active(gray_dst_active),
      .b_clear (gray_dst_clear)
  );

  assign source_count_next = source_count + count_t'(count_step);

  always @(posedge src_clk) begin
    count_step <= count_enable && $urandom_range(1) == 1;
  end

  always_ff @(posedge src_clk) begin
    if (!gray_src_active) begin
      source_count <= '0;
    end else begin
      source_count <= source_count_next;
    end
  end

  pa_gray_sync #(
      .WIDTH (CountWidth),
      .STAGES(2)
  ) u_gray (
      .src_clk   (src_clk),
      .src_active(gray_src_active),
      .src_clear (gray_src_clear),
      .src_count (source_count_next),
      .dst_clk   (dst_clk),
      .dst_active(gray_dst_active),
      .dst_count (destination_count)
  );

  // The published count is the last value the source has sent. It holds
  // through a hold of the source and returns to zero on its clear.
  always @(posedge src_clk) begin
    if (gray_src_clear) begin
      published <= '0;
    end else if (gray_src_active) begin
      published <= source_count_next;
      if (source_count_next != source_count) begin
        count_steps <= count_steps + 1;
      end
    end
  end

  always @(posedge dst_clk) begin
    count_t behind;
    count_t oldest;
    for (int i = CountLag - 1; i > 0; i--) begin
      published_history[i] <= published_history[i-1];
    end
    published_history[0] <= published;
    active_history <= {active_history[CountLag-2:0], gray_dst_active};
    destination_prev <= destination_count;
    destination_prev_valid <= monitor_enable && gray_dst_active;
    if (monitor_enable && gray_dst_active && gray_src_active) begin
      behind = published - destination_count;
      if (int'(behind) > CountHalf) begin
        $fatal(1, "tb_sync: gray count %0d ahead of the published %0d", destination_count,
               published);
      end
      if (destination_prev_valid) begin
        if (int'(count_t'(destination_count - destination_prev)) > CountHalf) begin
          $fatal(1, "tb_sync: gray count went back from %0d to %0d", destination_prev,
                 destination_count);
        end
        if (destination_count != destination_prev) begin
          count_moves++;
        end
      end
      oldest = published_history[CountLag-1];
      if (&active_history && int'(count_t'(destination_count - oldest)) > CountHalf) begin
        $fatal(1, "tb_sync: gray count %0d more than %0d clocks behind %0d", destination_count,
               CountLag, oldest);
      end
    end
  end

  // ==========================================================================
  // Held bus capture
  // ==========================================================================
  // The bus changes only while no load is pending, and a load is raised only
  // after the bus has been steady for two destination clocks.
  localparam int BusWidth = 16;
  localparam logic [BusWidth-1:0] BusReset = 16'hA5C3;

  logic        [BusWidth-1:0] bus_source;
  logic        [BusWidth-1:0] bus_captured;
  logic        [BusWidth-1:0] bus_expected;
  logic                       bus_load = 1'b0;
  bit                         bus_change = 1'b0;
  int unsigned                bus_steady = 0;
  int unsigned                bus_loads = 0;
  int unsigned                bus_resets = 0;

  pa_sync_bus #(
      .WIDTH      (BusWidth),
      .RESET_VALUE(BusReset)
  ) u_bus (
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_load (bus_load),
      .src_data (bus_source),
      .dst_data (bus_captured)
  );

  initial bus_source = '0;

  always @(posedge src_clk) begin
    if (bus_change) begin
      bus_source <= BusWidth'($urandom());
    end
  end

  always @(posedge dst_clk) begin
    bus_change <= 1'b0;
    if (!dst_rst_n) begin
      bus_expected <= BusReset;
      bus_load     <= 1'b0;
      bus_steady   <= 0;
      if (monitor_enable) begin
        bus_resets++;
      end
    end else begin
      if (monitor_enable && bus_captured !== bus_expected) begin
        $fatal(1, "tb_sync: bus %h, expected %h", bus_captured, bus_expected);
      end
      if (bus_load) begin
        bus_expected <= bus_source;
        bus_loads++;
      end
      if (bus_steady >= 4 && !bus_load && $urandom_range(3) == 0) begin
        bus_load <= 1'b1;
      end else begin
        bus_load <= 1'b0;
        if (!bus_load && $urandom_range(7) == 0) begin
          bus_change <= 1'b1;
          bus_steady <= 0;
        end else begin
          bus_steady <= bus_steady + 1;
        end
      end
    end
  end

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    source_reset_cycles      = 10;
    destination_reset_cycles = 10;
    repeat (4) @(posedge dst_clk);
    monitor_enable = 1'b1;
    for (int phase = 0; phase < NumPhases; phase++) begin
      source_half      = SourceHalf[phase];
      destination_half = DestinationHalf[phase];
      pulse_percent    = $urandom_range(10, 100);
      send_enable      = 1'b1;
      count_enable     = 1'b1;
      wait_active(400);
      for (int event_index = 0; event_index < EventsPerPhase; event_index++) begin
        repeat ($urandom_range(20, 600)) @(posedge src_clk);
        unit_reset(event_index % 4);
      end
      repeat (300) @(posedge src_clk);
      drain();
      $display(
          "phase %0d: clocks %0d/%0d ps, %0d accepted, %0d delivered, %0d dropped, %0d ignored, %0d resets",
          phase, 2 * source_half, 2 * destination_half, pulses_accepted, pulses_delivered,
          pulses_dropped, pulses_ignored, reset_events);
    end
    if (pulses_delivered < 500 || pulses_ignored == 0) begin
      $fatal(1, "tb_sync: too little traffic (%0d delivered, %0d ignored)", pulses_delivered,
             pulses_ignored);
    end
    if (count_moves < 1000 || bus_loads < 500 || bus_resets == 0) begin
      $fatal(1, "tb_sync: too little traffic (%0d gray moves, %0d bus loads, %0d bus resets)",
             count_moves, bus_loads, bus_resets);
    end
    $display("gray counter: %0d source steps, %0d destination moves; bus: %0d loads", count_steps,
             count_moves, bus_loads);
    $display("tb_sync: PASS");
    $finish;
  end

endmodule
