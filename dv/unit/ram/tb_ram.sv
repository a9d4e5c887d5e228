// ============================================================================
// tb_ram.sv : RAM wrapper test against a reference array
// ============================================================================

module tb_ram;

  localparam int NumSp = 4;
  localparam int NumTwoPort = 2;
  localparam int NumDual = 2;
  localparam int Cycles = 6000;
  localparam longint WatchdogCycles = 100_000;

  localparam int SpDepth[NumSp] = '{512, 48, 300, 64};
  localparam int SpWidth[NumSp] = '{160, 2048, 40, 32};
  localparam int TwoPortDepth[NumTwoPort] = '{512, 100};
  localparam int TwoPortWidth[NumTwoPort] = '{420, 50};
  localparam int DualDepth[NumDual] = '{512, 40};
  localparam int DualWidth[NumDual] = '{122, 130};

  logic   clk = 1'b0;
  logic   rclk = 1'b0;
  longint cycle = 0;
  int     reads_checked = 0;
  bit     sp_done           [     NumSp];
  bit     two_port_done     [NumTwoPort];
  bit     dual_done         [   NumDual];

  always #1562 clk = !clk;
  always #2155 rclk = !rclk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_ram: watchdog expired after %0d cycles", cycle);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < NumSp; i++) wait (sp_done[i]);
    for (int i = 0; i < NumTwoPort; i++) wait (two_port_done[i]);
    for (int i = 0; i < NumDual; i++) wait (dual_done[i]);
    if (reads_checked < 10_000) begin
      $fatal(1, "tb_ram: only %0d reads checked", reads_checked);
    end
    $display("tb_ram: %0d reads checked", reads_checked);
    $display("tb_ram: PASS");
    $finish;
  end

  function automatic logic [4095:0] random_bits();
    logic [4095:0] value;
    for (int i = 0; i < 4096; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // ==========================================================================
  // Single port
  // ==========================================================================
  for (genvar g = 0; g < NumSp; g++) begin : g_sp
    localparam int DEPTH = SpDepth[g];
    localparam int WIDTH = SpWidth[g];

    logic                     en;
    logic                     we;
    logic [$clog2(DEPTH)-1:0] addr;
    logic [        WIDTH-1:0] wdata;
    logic [        WIDTH-1:0] rdata;
    logic [        WIDTH-1:0] reference             [DEPTH];
    logic [        WIDTH-1:0] expected;
    bit                       expected_valid = 1'b0;

    pa_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    always @(posedge clk) begin
      if (expected_valid && rdata !== expected) begin
        $fatal(1, "sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      if (en && !we) begin
        expected       <= reference[addr];
        expected_valid <= 1'b1;
        reads_checked++;
      end
      if (en && we) begin
        reference[addr] <= wdata;
      end
    end

    initial begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      for (int a = 0; a < DEPTH; a++) begin
        @(posedge clk);
        en    <= 1'b1;
        we    <= 1'b1;
        addr  <= a;
        wdata <= WIDTH'(random_bits());
      end
      repeat (Cycles) begin
        @(posedge clk);
        en    <= $urandom_range(99) < 70;
        we    <= $urandom_range(99) < 40;
        addr  <= $urandom_range(DEPTH - 1);
        wdata <= WIDTH'(random_bits());
      end
      @(posedge clk);
      en <= 1'b0;
      repeat (2) @(posedge clk);
      sp_done[g] = 1'b1;
    end
  end

  // ==========================================================================
  // One read and one write port
  // ==========================================================================
  for (genvar g = 0; g < NumTwoPort; g++) begin : g_two_port
    localparam int DEPTH = TwoPortDepth[g];
    localparam int WIDTH = TwoPortWidth[g];

    logic                     we;
    logic [$clog2(DEPTH)-1:0] waddr;
    logic [        WIDTH-1:0] wdata;
    logic                     re;
    logic [$clog2(DEPTH)-1:0] raddr;
    logic [        WIDTH-1:0] rdata;
    logic [        WIDTH-1:0] reference             [DEPTH];
    logic [        WIDTH-1:0] expected;
    bit                       expected_valid = 1'b0;
    int                       collisions = 0;

    pa_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    // A read of the address written in the same clock returns the old word.
    always @(posedge clk) begin
      if (expected_valid && rdata !== expected) begin
        $fatal(1, "1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      if (re) begin
        expected       <= reference[raddr];
        expected_valid <= 1'b1;
        reads_checked++;
        if (we && waddr == raddr) collisions <= collisions + 1;
      end
      if (we) begin
        reference[waddr] <= wdata;
      end
    end

    initial begin
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      for (int a = 0; a < DEPTH; a++) begin
        @(posedge clk);
        we    <= 1'b1;
        waddr <= a;
        wdata <= WIDTH'(random_bits());
      end
      repeat (Cycles) begin
        @(posedge clk);
        we    <= $urandom_range(99) < 60;
        re    <= $urandom_range(99) < 60;
        waddr <= $urandom_range(DEPTH - 1);
        raddr <= $urandom_range(DEPTH - 1);
        wdata <= WIDTH'(random_bits());
        if ($urandom_range(99) < 20) raddr <= waddr;
      end
      @(posedge clk);
      we <= 1'b0;
      re <= 1'b0;
      repeat (2) @(posedge clk);
      if (collisions == 0) begin
        $fatal(1, "1r1w %0dx%0d: no read met a write", DEPTH, WIDTH);
      end
      two_port_done[g] = 1'b1;
    end
  end

  // ==========================================================================
  // Dual clock
  // ==========================================================================
  // Writes go to one half of the array and reads to the other, and the
  // halves swap after a quiet gap, so no read meets a write in flight.
  for (genvar g = 0; g < NumDual; g++) begin : g_dual
    localparam int DEPTH = DualDepth[g];
    localparam int WIDTH = DualWidth[g];
    localparam int Half = DEPTH / 2;

    logic                     we;
    logic [$clog2(DEPTH)-1:0] waddr;
    logic [        WIDTH-1:0] wdata;
    logic                     re;
    logic [$clog2(DEPTH)-1:0] raddr;
    logic [        WIDTH-1:0] rdata;
    logic [        WIDTH-1:0] reference             [DEPTH];
    logic [        WIDTH-1:0] expected;
    bit                       expected_valid = 1'b0;
    bit                       write_upper = 1'b0;
    bit                       traffic = 1'b0;
    bit                       filled = 1'b0;

    pa_ram_dc #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .wclk (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .rclk (rclk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    always @(posedge clk) begin
      if (we) reference[waddr] <= wdata;
    end

    always @(posedge rclk) begin
      if (expected_valid && rdata !== expected) begin
        $fatal(1, "dc %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      if (re) begin
        expected       <= reference[raddr];
        expected_valid <= 1'b1;
        reads_checked++;
      end
    end

    initial begin
      we = 1'b0;
      waddr = '0;
      wdata = '0;
      for (int a = 0; a < DEPTH; a++) begin
        @(posedge clk);
        we    <= 1'b1;
        waddr <= a;
        wdata <= WIDTH'(random_bits());
      end
      @(posedge clk);
      we <= 1'b0;
      filled = 1'b1;
      for (int swap = 0; swap < 12; swap++) begin
        traffic = 1'b1;
        repeat (Cycles / 12) begin
          @(posedge clk);
          we    <= $urandom_range(99) < 60;
          waddr <= (write_upper ? Half : 0) + $urandom_range(Half - 1);
          wdata <= WIDTH'(random_bits());
        end
        @(posedge clk);
        we <= 1'b0;
        traffic = 1'b0;
        repeat (6) @(posedge clk);
        write_upper = !write_upper;
      end
      dual_done[g] = 1'b1;
    end

    initial begin
      re = 1'b0;
      raddr = '0;
      wait (filled);
      forever begin
        @(posedge rclk);
        re    <= traffic && ($urandom_range(99) < 60);
        raddr <= (write_upper ? 0 : Half) + $urandom_range(Half - 1);
      end
    end
  end

endmodule
