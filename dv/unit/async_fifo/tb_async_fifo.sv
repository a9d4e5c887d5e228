// ============================================================================
// tb_async_fifo.sv : pa_async_fifo scoreboard test with unit resets
// ============================================================================

module tb_async_fifo;

  localparam int NumBenches = 2;
  localparam int NumPhases = 6;
  localparam longint WatchdogCycles = 400_000;

  // Clock half periods in ps for each phase, write then read.
  localparam int WriteHalf[NumPhases] = '{1562, 2155, 1562, 5000, 1562, 1000};
  localparam int ReadHalf[NumPhases] = '{2155, 1562, 6667, 1562, 1563, 1000};

  bit     bench_done    [NumBenches];
  longint wd_cycles;
  logic   wd_clk = 1'b0;

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always #2000 wd_clk = !wd_clk;

  initial wd_cycles = 0;

  always @(posedge wd_clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles > WatchdogCycles) begin
      $fatal(1, "tb_async_fifo: watchdog expired after %0d cycles", wd_cycles);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (bench_done[0] && bench_done[1]);
    $display("tb_async_fifo: PASS");
    $finish;
  end

  // ==========================================================================
  // Benches
  // ==========================================================================
  for (genvar g = 0; g < NumBenches; g++) begin : g_bench
    localparam int unsigned DEPTH = (g == 0) ? 8 : 512;
    localparam int unsigned WIDTH = (g == 0) ? 32 : 122;

    typedef struct {
      logic [WIDTH-1:0] data;
      int unsigned      read_holds;
      int unsigned      write_holds;
    } entry_t;

    logic                          wclk = 1'b0;
    logic                          rclk = 1'b0;
    int                            write_half = 1562;
    int                            read_half = 2155;
    logic                          wrst_n;
    logic                          wvalid;
    logic                          wready;
    logic        [      WIDTH-1:0] wdata;
    logic        [$clog2(DEPTH):0] wcount;
    logic                          w_active;
    logic                          rrst_n;
    logic                          rvalid;
    logic                          rready;
    logic        [      WIDTH-1:0] rdata;
    logic                          r_active;

    entry_t                        expected               [$];
    int unsigned                   read_holds = 0;
    int unsigned                   write_holds = 0;
    logic                          w_active_seen = 1'b0;
    logic                          r_active_seen = 1'b0;
    int unsigned                   next_sequence = 0;
    int unsigned                   words_written = 0;
    int unsigned                   words_read = 0;
    int unsigned                   words_dropped = 0;
    int unsigned                   reset_events = 0;

    int                            write_reset_cycles = 0;
    int                            read_reset_cycles = 0;
    bit                            write_enable = 1'b0;
    int unsigned                   valid_percent = 50;
    int unsigned                   ready_percent = 50;

    always #(write_half) wclk = !wclk;
    always #(read_half) rclk = !rclk;

    pa_async_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .wclk    (wclk),
        .wrst_n  (wrst_n),
        .wvalid  (wvalid),
        .wready  (wready),
        .wdata   (wdata),
        .wcount  (wcount),
        .w_active(w_active),
        .rclk    (rclk),
        .rrst_n  (rrst_n),
        .rvalid  (rvalid),
        .rready  (rready),
        .rdata   (rdata),
        .r_active(r_active)
    );

    function automatic logic [WIDTH-1:0] make_word(int unsigned sequence_number);
      logic [WIDTH-1:0] word;
      for (int i = 0; i < WIDTH; i += 32) begin
        word[i+:32] = $urandom();
      end
      word[31:0] = sequence_number;
      return word;
    endfunction

    // ========================================================================
    // Write domain driver
    // ========================================================================
    initial begin
      wrst_n = 1'b0;
      wvalid = 1'b0;
      wdata  = '0;
      forever begin
        @(posedge wclk);
        if (write_reset_cycles > 0) begin
          write_reset_cycles <= write_reset_cycles - 1;
          wrst_n             <= 1'b0;
          wvalid             <= 1'b0;
        end else if (!wrst_n) begin
          // First cycle out of reset always offers a word.
          wrst_n <= 1'b1;
          if (write_enable) begin
            wvalid        <= 1'b1;
            wdata         <= make_word(next_sequence);
            next_sequence <= next_sequence + 1;
          end
        end else if (!wvalid || wready) begin
          if (write_enable && ($urandom_range(99) < valid_percent)) begin
            wvalid        <= 1'b1;
            wdata         <= make_word(next_sequence);
            next_sequence <= next_sequence + 1;
          end else begin
            wvalid <= 1'b0;
          end
        end
      end
    end

    // ========================================================================
    // Read domain driver
    // ========================================================================
    initial begin
      rrst_n = 1'b0;
      rready = 1'b0;
      forever begin
        @(posedge rclk);
        if (read_reset_cycles > 0) begin
          read_reset_cycles <= read_reset_cycles - 1;
          rrst_n            <= 1'b0;
          rready            <= 1'b0;
        end else if (!rrst_n) begin
          rrst_n <= 1'b1;
          rready <= 1'b1;
        end else begin
          rready <= $urandom_range(99) < ready_percent;
        end
      end
    end

    // ========================================================================
    // Scoreboard
    // ========================================================================
    // A word may be dropped only if the read side has been held since it was
    // written, or the write side has been held between it and the word that
    // is read. A word written before the last read-side hold is stale.
    always @(posedge wclk) begin
      w_active_seen <= w_active;
      if (w_active_seen && !w_active) begin
        write_holds <= write_holds + 1;
      end
      if (wvalid && wready) begin
        expected.push_back('{wdata, read_holds, write_holds});
        words_written <= words_written + 1;
      end
    end

    always @(posedge rclk) begin
      r_active_seen <= r_active;
      if (r_active_seen && !r_active) begin
        read_holds <= read_holds + 1;
      end
      if (rvalid && rready) begin
        check_word(rdata);
      end
    end

    task automatic check_word(logic [WIDTH-1:0] word);
      int index = -1;
      foreach (expected[i]) begin
        if (expected[i].data == word) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        $fatal(1, "bench %0d: read word %h was never written or was read twice", g, word);
      end
      if (expected[index].read_holds != read_holds) begin
        $fatal(1, "bench %0d: stale word %0d read after a read-side hold", g, word[31:0]);
      end
      for (int i = 0; i < index; i++) begin
        if (expected[i].read_holds == read_holds &&
            expected[i].write_holds == expected[index].write_holds) begin
          $fatal(1, "bench %0d: word %0d lost ahead of word %0d without a reset", g,
                 expected[i].data[31:0], word[31:0]);
        end
      end
      words_dropped += index;
      words_read++;
      repeat (index + 1) void'(expected.pop_front());
    endtask

    // ========================================================================
    // Phases
    // ========================================================================
    task automatic wait_active(int limit);
      int cycles = 0;
      while (!(w_active && r_active)) begin
        @(posedge wclk);
        cycles++;
        if (cycles > limit) begin
          $fatal(1, "bench %0d: crossing not active %0d cycles after reset", g, limit);
        end
      end
    endtask

    task automatic unit_reset(int kind);
      int unsigned write_before = write_holds;
      int unsigned read_before = read_holds;
      int          write_length = $urandom_range(1, 24);
      int          read_length = $urandom_range(1, 24);
      wait_active(400);
      reset_events++;
      case (kind)
        0: write_reset_cycles = write_length;
        1: read_reset_cycles = read_length;
        2: begin
          write_reset_cycles = write_length;
          read_reset_cycles  = read_length;
        end
        default: begin
          write_reset_cycles = write_length;
          repeat ($urandom_range(1, 6)) @(posedge wclk);
          read_reset_cycles = read_length;
        end
      endcase
      for (int cycles = 0; write_holds == write_before || read_holds == read_before; cycles++) begin
        @(posedge wclk);
        if (cycles > 400) begin
          $fatal(1, "bench %0d: reset kind %0d did not hold both sides", g, kind);
        end
      end
      wait (write_reset_cycles == 0 && read_reset_cycles == 0 && wrst_n && rrst_n);
      wait_active(400);
    endtask

    task automatic drain();
      int idle = 0;
      int cycles = 0;
      write_enable = 1'b0;
      while (idle < 64) begin
        @(posedge rclk);
        cycles++;
        idle = (wvalid || rvalid) ? 0 : idle + 1;
        if (cycles > 20_000) begin
          $fatal(1, "bench %0d: FIFO did not drain", g);
        end
      end
      foreach (expected[i]) begin
        if (expected[i].read_holds == read_holds && expected[i].write_holds == write_holds) begin
          $fatal(1, "bench %0d: word %0d never delivered", g, expected[i].data[31:0]);
        end
      end
      words_dropped += expected.size();
      expected.delete();
    endtask

    initial begin
      write_reset_cycles = 10;
      read_reset_cycles  = 10;
      for (int phase = 0; phase < NumPhases; phase++) begin
        write_half    = WriteHalf[phase] + g * 7;
        read_half     = ReadHalf[phase] + g * 11;
        valid_percent = $urandom_range(20, 100);
        ready_percent = $urandom_range(20, 100);
        write_enable  = 1'b1;
        wait_active(400);
        for (int event_index = 0; event_index < 8; event_index++) begin
          repeat ($urandom_range(20, 400)) @(posedge wclk);
          if (event_index % 2 == 0) begin
            valid_percent = $urandom_range(20, 100);
            ready_percent = $urandom_range(5, 100);
          end
          unit_reset(event_index % 4);
        end
        repeat (300) @(posedge wclk);
        drain();
        $display(
            "bench %0d phase %0d: clocks %0d/%0d ps, %0d written, %0d read, %0d dropped, %0d resets",
            g, phase, 2 * write_half, 2 * read_half, words_written, words_read, words_dropped,
            reset_events);
      end
      if (words_read < 1000) begin
        $fatal(1, "bench %0d: only %0d words read", g, words_read);
      end
      bench_done[g] = 1'b1;
    end
  end

endmodule
