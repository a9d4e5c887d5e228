// ============================================================================
// tb_fifo.sv : pa_fifo random traffic test with flush and reset
// ============================================================================

module tb_fifo;

  localparam int NumBenches = 6;
  localparam int NumPhases = 5;
  localparam int PhaseCycles = 6000;
  localparam int FullRateCycles = 1000;
  localparam longint WatchdogCycles = 200_000;

  localparam int BenchDepth[NumBenches] = '{1, 4, 5, 3, 64, 100};
  localparam int BenchWidth[NumBenches] = '{8, 32, 16, 2000, 200, 64};

  logic   clk = 1'b0;
  longint cycle = 0;
  bit     bench_done [NumBenches];

  always #1562 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_fifo: watchdog expired after %0d cycles", cycle);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int b = 0; b < NumBenches; b++) begin
      wait (bench_done[b]);
    end
    $display("tb_fifo: PASS");
    $finish;
  end

  // ==========================================================================
  // Benches
  // ==========================================================================
  for (genvar g = 0; g < NumBenches; g++) begin : g_bench
    localparam int unsigned DEPTH = BenchDepth[g];
    localparam int unsigned WIDTH = BenchWidth[g];

    logic                              rst_n;
    logic                              flush;
    logic                              in_valid;
    logic                              in_ready;
    logic        [          WIDTH-1:0] in_data;
    logic                              out_valid;
    logic                              out_ready;
    logic        [          WIDTH-1:0] out_data;
    logic        [$clog2(DEPTH+1)-1:0] count;

    logic        [          WIDTH-1:0] expected            [$];
    int unsigned                       valid_percent = 50;
    int unsigned                       ready_percent = 50;
    int unsigned                       flush_per_mille = 0;
    int unsigned                       reset_per_mille = 0;
    int                                reset_cycles = 0;
    int unsigned                       words_in = 0;
    int unsigned                       words_out = 0;
    int unsigned                       words_flushed = 0;
    int unsigned                       flushes = 0;
    int unsigned                       resets = 0;
    int unsigned                       full_cycles = 0;
    int unsigned                       pops_in_window = 0;
    bit                                measure = 1'b0;

    pa_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    function automatic logic [WIDTH-1:0] make_word();
      logic [WIDTH-1:0] word;
      for (int i = 0; i < WIDTH; i += 32) begin
        word[i+:32] = $urandom();
      end
      return word;
    endfunction

    // ========================================================================
    // Driver
    // ========================================================================
    initial begin
      rst_n        = 1'b0;
      flush        = 1'b0;
      in_valid     = 1'b0;
      in_data      = '0;
      out_ready    = 1'b0;
      reset_cycles = 4;
      forever begin
        @(posedge clk);
        if (reset_cycles > 0) begin
          reset_cycles <= reset_cycles - 1;
          rst_n        <= 1'b0;
          flush        <= 1'b0;
          in_valid     <= 1'b0;
          out_ready    <= 1'b0;
        end else if (!rst_n) begin
          // First cycle out of reset offers a word and accepts one.
          rst_n     <= 1'b1;
          in_valid  <= 1'b1;
          in_data   <= make_word();
          out_ready <= 1'b1;
        end else begin
          if ($urandom_range(999) < reset_per_mille) begin
            reset_cycles <= $urandom_range(1, 5);
          end
          flush     <= $urandom_range(999) < flush_per_mille;
          out_ready <= $urandom_range(99) < ready_percent;
          if (!in_valid || in_ready) begin
            in_valid <= $urandom_range(99) < valid_percent;
            in_data  <= make_word();
          end
        end
      end
    end

    // ========================================================================
    // Scoreboard
    // ========================================================================
    always @(posedge clk) begin
      if (!rst_n) begin
        expected.delete();
      end else begin
        if (count != expected.size()) begin
          $fatal(1, "bench %0d: count %0d, model holds %0d", g, count, expected.size());
        end
        if (out_valid != (expected.size() != 0)) begin
          $fatal(1, "bench %0d: out_valid %0b with %0d words held", g, out_valid, expected.size());
        end
        if (out_valid && out_ready) begin
          if (out_data != expected[0]) begin
            $fatal(1, "bench %0d: word %0d read %h, expected %h", g, words_out, out_data,
                   expected[0]);
          end
          void'(expected.pop_front());
          words_out++;
          if (measure) pops_in_window++;
        end
        if (in_valid && in_ready) begin
          if (flush) begin
            $fatal(1, "bench %0d: word taken during flush", g);
          end
          expected.push_back(in_data);
          words_in++;
        end
        if (flush) begin
          words_flushed += expected.size();
          flushes++;
          expected.delete();
        end
        if (expected.size() == DEPTH) full_cycles++;
      end
    end

    // ========================================================================
    // Phases
    // ========================================================================
    initial begin
      wait (rst_n);

      // Fill to full before the random phases.
      valid_percent = 100;
      ready_percent = 5;
      repeat (4 * DEPTH + 40) @(posedge clk);

      for (int phase = 0; phase < NumPhases; phase++) begin
        valid_percent   = $urandom_range(10, 100);
        ready_percent   = $urandom_range(10, 100);
        flush_per_mille = $urandom_range(0, 8);
        reset_per_mille = $urandom_range(0, 3);
        repeat (PhaseCycles) @(posedge clk);
      end

      // Full rate, no flush or reset, must move one word every clock. in_ready
      // does not look at out_ready, so a single entry moves every other clock.
      valid_percent   = 100;
      ready_percent   = 100;
      flush_per_mille = 0;
      reset_per_mille = 0;
      wait (rst_n && reset_cycles == 0);
      repeat (2 * DEPTH + 8) @(posedge clk);
      measure = 1'b1;
      repeat (FullRateCycles) @(posedge clk);
      measure = 1'b0;
      if (pops_in_window != ((DEPTH == 1) ? FullRateCycles / 2 : FullRateCycles)) begin
        $fatal(1, "bench %0d: %0d words in %0d clocks at full rate", g, pops_in_window,
               FullRateCycles);
      end
      if (resets == 0 && flushes == 0) begin
        $fatal(1, "bench %0d: no flush or reset exercised", g);
      end
      if (full_cycles == 0) begin
        $fatal(1, "bench %0d: never full", g);
      end
      $display("bench %0d (%0dx%0d): %0d in, %0d out, %0d flushed, %0d flushes, %0d full clocks",
               g, DEPTH, WIDTH, words_in, words_out, words_flushed, flushes, full_cycles);
      bench_done[g] = 1'b1;
    end

    always @(posedge clk) begin
      if (rst_n && reset_cycles > 0) resets++;
    end
  end

endmodule
