// ============================================================================
// tb_sync.sv : pa_sync_pulse and pa_sync_bit test with unit resets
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
    send_enable = 1'b0;
    repeat (64) @(posedge src_clk);
    repeat (64) @(posedge dst_clk);
    if (expected.size() != 0) begin
      $fatal(1, "tb_sync: %0d accepted pulses never delivered", expected.size());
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
    $display("tb_sync: PASS");
    $finish;
  end

endmodule
