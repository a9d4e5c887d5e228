// ============================================================================
// tb_gates_reset.sv : netlist reset test started from X
// ============================================================================

`timescale 1ps / 1ps

module tb_gates_reset;

  localparam int CORE_PERIOD = 3125;
  localparam int DISP_PERIOD = 4310;
  localparam int RESET_CLOCKS = 8;
  localparam int DISP_EN_CLOCKS = 4;
  localparam int WATCHDOG_CORE_CLOCKS = 40_000;
  localparam int ERROR_LIMIT = 40;
  localparam int CONTROL_CLOCKS = 64;
  localparam int PROGRESS_CLOCKS = 500;
  localparam int POWER_ON_CLOCKS = 256;

  // Small legal timing with lines long enough for the first quads to arrive
  // between the slice latch and the first active line
  localparam int HACT = 4;
  localparam int HTOT = 48;
  localparam int VACT = 32;
  localparam int VTOT = 36;
  localparam int LEAD = 96;
  localparam int FRAME_VALID_CLOCKS = HACT * VACT;

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_DISP_HACT = 16'h0010;
  localparam logic [15:0] REG_DISP_HTOT = 16'h0014;
  localparam logic [15:0] REG_DISP_VACT = 16'h0018;
  localparam logic [15:0] REG_DISP_VTOT = 16'h001C;
  localparam logic [15:0] REG_LATCH_LEAD = 16'h0020;
  localparam logic [15:0] REG_UNMAPPED = 16'h0024;
  localparam logic [15:0] EYE_COMMIT = 16'h000;
  localparam logic [15:0] EYE_EB_BASE_LO = 16'h010;
  localparam logic [15:0] EYE_HDR_BASE_LO = 16'h018;
  localparam logic [15:0] EYE_SRC_SIZE = 16'h020;
  localparam logic [15:0] EYE_FALLBACK = 16'h02C;
  localparam logic [15:0] EYE_IRQ_ENABLE = 16'h204;
  localparam logic [31:0] ID_VALUE = 32'h5041_4C53;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] CTRL_RUN = 32'h7;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  logic clk_core = 1'b0;
  logic clk_disp = 1'b0;
  logic rst_core_n = 1'b0;
  logic rst_disp_n = 1'b0;

  initial begin
    forever begin
      #(CORE_PERIOD / 2);
      clk_core = 1'b1;
      #(CORE_PERIOD - CORE_PERIOD / 2);
      clk_core = 1'b0;
    end
  end

  initial begin
    #(DISP_PERIOD / 3);
    forever begin
      #(DISP_PERIOD / 2);
      clk_disp = 1'b1;
      #(DISP_PERIOD - DISP_PERIOD / 2);
      clk_disp = 1'b0;
    end
  end

  // Rising edges of each clock sampled inside the current reset
  int core_edges_in_core_reset = 0;
  int disp_edges_in_disp_reset = 0;
  int disp_edges_in_core_reset = 0;
  int core_clock = 0;

  always @(posedge clk_core) begin
    core_clock <= core_clock + 1;
    core_edges_in_core_reset <= rst_core_n ? 0 : core_edges_in_core_reset + 1;
  end

  always @(posedge clk_disp) begin
    disp_edges_in_disp_reset <= rst_disp_n ? 0 : disp_edges_in_disp_reset + 1;
    disp_edges_in_core_reset <= rst_core_n ? 0 : disp_edges_in_core_reset + 1;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic         irq_eye0;
  logic         irq_eye1;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 15:0] paddr = '0;
  logic [ 31:0] pwdata = '0;
  logic [  3:0] pstrb = '0;
  logic [  2:0] pprot = '0;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

  logic         m0_arvalid;
  logic         m0_arready;
  logic [ 39:0] m0_araddr;
  logic [  5:0] m0_arid;
  logic [  7:0] m0_arlen;
  logic [  2:0] m0_arsize;
  logic [  1:0] m0_arburst;
  logic         m0_arlock;
  logic [  3:0] m0_arcache;
  logic [  2:0] m0_arprot;
  logic [  3:0] m0_arqos;
  logic         m0_rvalid;
  logic         m0_rready;
  logic [255:0] m0_rdata;
  logic [  5:0] m0_rid;
  logic [  1:0] m0_rresp;
  logic         m0_rlast;

  logic         m1_arvalid;
  logic         m1_arready;
  logic [ 39:0] m1_araddr;
  logic [  5:0] m1_arid;
  logic [  7:0] m1_arlen;
  logic [  2:0] m1_arsize;
  logic [  1:0] m1_arburst;
  logic         m1_arlock;
  logic [  3:0] m1_arcache;
  logic [  2:0] m1_arprot;
  logic [  3:0] m1_arqos;
  logic         m1_rvalid;
  logic         m1_rready;
  logic [255:0] m1_rdata;
  logic [  5:0] m1_rid;
  logic [  1:0] m1_rresp;
  logic         m1_rlast;

  logic         pix0_valid;
  logic [119:0] pix0_data;
  logic         pix0_sof;
  logic         pix0_sol;
  logic         pix0_eol;
  logic         pix1_valid;
  logic [119:0] pix1_data;
  logic         pix1_sof;
  logic         pix1_sol;
  logic         pix1_eol;

  pa_lsr_top u_dut (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clk_disp  (clk_disp),
      .rst_disp_n(rst_disp_n),
      .irq_eye0  (irq_eye0),
      .irq_eye1  (irq_eye1),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .m0_arvalid(m0_arvalid),
      .m0_arready(m0_arready),
      .m0_araddr (m0_araddr),
      .m0_arid   (m0_arid),
      .m0_arlen  (m0_arlen),
      .m0_arsize (m0_arsize),
      .m0_arburst(m0_arburst),
      .m0_arlock (m0_arlock),
      .m0_arcache(m0_arcache),
      .m0_arprot (m0_arprot),
      .m0_arqos  (m0_arqos),
      .m0_rvalid (m0_rvalid),
      .m0_rready (m0_rready),
      .m0_rdata  (m0_rdata),
      .m0_rid    (m0_rid),
      .m0_rresp  (m0_rresp),
      .m0_rlast  (m0_rlast),
      .m1_arvalid(m1_arvalid),
      .m1_arready(m1_arready),
      .m1_araddr (m1_araddr),
      .m1_arid   (m1_arid),
      .m1_arlen  (m1_arlen),
      .m1_arsize (m1_arsize),
      .m1_arburst(m1_arburst),
      .m1_arlock (m1_arlock),
      .m1_arcache(m1_arcache),
      .m1_arprot (m1_arprot),
      .m1_arqos  (m1_arqos),
      .m1_rvalid (m1_rvalid),
      .m1_rready (m1_rready),
      .m1_rdata  (m1_rdata),
      .m1_rid    (m1_rid),
      .m1_rresp  (m1_rresp),
      .m1_rlast  (m1_rlast),
      .pix0_valid(pix0_valid),
      .pix0_data (pix0_data),
      .pix0_sof  (pix0_sof),
      .pix0_sol  (pix0_sol),
      .pix0_eol  (pix0_eol),
      .pix1_valid(pix1_valid),
      .pix1_data (pix1_data),
      .pix1_sof  (pix1_sof),
      .pix1_sol  (pix1_sol),
      .pix1_eol  (pix1_eol)
  );

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Zero data makes every header a constant tile of one sector and every
  // tile black, so the frames stream real fills with known contents.
  int requests[2];
  int beats[2];
  int overflows[2];

  pa_gates_axi u_mem0 (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .arvalid  (m0_arvalid),
      .arready  (m0_arready),
      .araddr   (m0_araddr),
      .arid     (m0_arid),
      .arlen    (m0_arlen),
      .rvalid   (m0_rvalid),
      .rready   (m0_rready),
      .rdata    (m0_rdata),
      .rid      (m0_rid),
      .rresp    (m0_rresp),
      .rlast    (m0_rlast),
      .requests (requests[0]),
      .beats    (beats[0]),
      .overflows(overflows[0])
  );

  pa_gates_axi u_mem1 (
      .clk      (clk_core),
      .rst_n    (rst_core_n),
      .arvalid  (m1_arvalid),
      .arready  (m1_arready),
      .araddr   (m1_araddr),
      .arid     (m1_arid),
      .arlen    (m1_arlen),
      .rvalid   (m1_rvalid),
      .rready   (m1_rready),
      .rdata    (m1_rdata),
      .rid      (m1_rid),
      .rresp    (m1_rresp),
      .rlast    (m1_rlast),
      .requests (requests[1]),
      .beats    (beats[1]),
      .overflows(overflows[1])
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int errors = 0;
  int checks = 0;
  bit checking = 1'b0;
  bit power_on = 1'b1;
  int valid_clocks[2];
  int sof_clocks[2];

  // Listed control outputs, counted one by one for the summary
  localparam int OUTPUTS = 16;
  string output_names[OUTPUTS] = '{
      "pready", "pslverr", "irq_eye0", "irq_eye1", "m0_arvalid", "m0_rready", "m1_arvalid",
      "m1_rready", "pix0_valid", "pix0_sof", "pix0_sol", "pix0_eol", "pix1_valid", "pix1_sof",
      "pix1_sol", "pix1_eol"
  };
  int samples[OUTPUTS];
  int unknown_samples[OUTPUTS];

  task automatic fail(input string text);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR %0t ps: %s", $time, text);
  endtask

  task automatic known(input string name, input logic [255:0] value);
    checks++;
    if (^value === 1'bx) fail($sformatf("%s is unknown (%b)", name, value[7:0]));
  endtask

  task automatic known_output(input int index, input logic value);
    samples[index]++;
    if (value !== 1'b0 && value !== 1'b1) unknown_samples[index]++;
    known(output_names[index], value);
  endtask

  task automatic low(input string name, input logic value, input string when);
    checks++;
    if (value !== 1'b0) fail($sformatf("%s is %b %s", name, value, when));
  endtask

  // An output is registered, so it holds its reset value from the first
  // rising edge sampled in reset. After power-on the outputs start from X,
  // so the in-reset values are checked at the end of the hold only.
  always @(negedge clk_core) begin
    if (checking) begin
      known_output(0, pready);
      known_output(1, pslverr);
      known_output(2, irq_eye0);
      known_output(3, irq_eye1);
      known_output(4, m0_arvalid);
      known_output(5, m0_rready);
      known_output(6, m1_arvalid);
      known_output(7, m1_rready);
      if (m0_arvalid === 1'b1) known("m0 AR fields", {m0_araddr, m0_arid, m0_arlen});
      if (m1_arvalid === 1'b1) known("m1 AR fields", {m1_araddr, m1_arid, m1_arlen});
    end
    if (!rst_core_n && (power_on ? core_edges_in_core_reset >= RESET_CLOCKS :
                        core_edges_in_core_reset >= 1)) begin
      low("pready", pready, "in a core reset");
      low("m0_arvalid", m0_arvalid, "in a core reset");
      low("m0_rready", m0_rready, "in a core reset");
      low("m1_arvalid", m1_arvalid, "in a core reset");
      low("m1_rready", m1_rready, "in a core reset");
      low("irq_eye0", irq_eye0, "in a core reset");
      low("irq_eye1", irq_eye1, "in a core reset");
    end
  end

  always @(negedge clk_disp) begin
    if (checking) begin
      known_output(8, pix0_valid);
      known_output(9, pix0_sof);
      known_output(10, pix0_sol);
      known_output(11, pix0_eol);
      known_output(12, pix1_valid);
      known_output(13, pix1_sof);
      known_output(14, pix1_sol);
      known_output(15, pix1_eol);
      if (pix0_valid === 1'b1) known("pix0_data", pix0_data);
      if (pix1_valid === 1'b1) known("pix1_data", pix1_data);
      valid_clocks[0] += int'(pix0_valid === 1'b1);
      valid_clocks[1] += int'(pix1_valid === 1'b1);
      sof_clocks[0] += int'(pix0_sof === 1'b1);
      sof_clocks[1] += int'(pix1_sof === 1'b1);
    end
    if (!rst_disp_n && (power_on ? disp_edges_in_disp_reset >= RESET_CLOCKS :
                        disp_edges_in_disp_reset >= 1)) begin
      low("pix0_valid", pix0_valid, "in a display reset");
      low("pix1_valid", pix1_valid, "in a display reset");
    end
    // A core reset clears DISP_EN, which the display side sees within
    // DISP_EN_CLOCKS, and the registered stream follows one clock later
    if (!rst_core_n && !power_on && disp_edges_in_core_reset > DISP_EN_CLOCKS + 1) begin
      low("pix0_valid", pix0_valid, "after DISP_EN cleared by a core reset");
      low("pix1_valid", pix1_valid, "after DISP_EN cleared by a core reset");
    end
  end

  task automatic report_outputs();
    for (int index = 0; index < OUTPUTS; index++) begin
      $display("RESET OUTPUT %-10s %s, %0d of %0d samples unknown", output_names[index],
               unknown_samples[index] == 0 && samples[index] > 0 ? "PASS" : "FAIL",
               unknown_samples[index], samples[index]);
    end
  endtask

  task automatic finish_test();
    report_outputs();
    $display("reset test: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("RESET PASS");
    else $display("RESET FAIL %0d errors", errors);
    $finish;
  endtask

  // ==========================================================================
  // APB
  // ==========================================================================

  // Phases are driven at the falling edge and the access is judged just
  // before the rising edge that completes it
  task automatic apb_setup(input logic write, input logic [15:0] address, input logic [31:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
  endtask

  task automatic apb_access(input string what, input logic [31:0] expected, input logic check_data,
                            input logic expected_error);
    penable = 1'b1;
    #(CORE_PERIOD / 2 - 10);
    if (pready !== 1'b1) fail($sformatf("%s: pready is %b in the access phase", what, pready));
    if (pslverr !== expected_error)
      fail($sformatf("%s: pslverr is %b, expected %b", what, pslverr, expected_error));
    if (check_data && prdata !== expected)
      fail($sformatf("%s: read %h, expected %h", what, prdata, expected));
    @(negedge clk_core);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] address, input logic [31:0] expected,
                          input logic check_data, input logic expected_error, input string what);
    @(negedge clk_core);
    apb_setup(1'b0, address, '0);
    @(negedge clk_core);
    apb_access(what, expected, check_data, expected_error);
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    @(negedge clk_core);
    apb_setup(1'b1, address, data);
    @(negedge clk_core);
    apb_access($sformatf("write %h", address), '0, 1'b0, 1'b0);
  endtask

  // Setup phase in the last clock of the core reset, access phase in the
  // first clock after it
  task automatic release_core_with_read(input logic [15:0] address, input logic [31:0] expected,
                                        input string what);
    while (core_edges_in_core_reset < RESET_CLOCKS || disp_edges_in_core_reset < RESET_CLOCKS)
      @(negedge clk_core);
    apb_setup(1'b0, address, '0);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    apb_access(what, expected, 1'b1, 1'b0);
  endtask

  task automatic program_block();
    logic [15:0] base;
    apb_write(REG_DISP_HACT, HACT);
    apb_write(REG_DISP_HTOT, HTOT);
    apb_write(REG_DISP_VACT, VACT);
    apb_write(REG_DISP_VTOT, VTOT);
    apb_write(REG_LATCH_LEAD, LEAD);
    for (int eye = 0; eye < 2; eye++) begin
      base = 16'h1000 * (eye + 1);
      apb_write(base + EYE_EB_BASE_LO, 32'h0010_0000);
      apb_write(base + EYE_HDR_BASE_LO, 32'h0000_1000);
      apb_write(base + EYE_SRC_SIZE, 32'd16 | (32'd32 << 16));
      apb_write(base + EYE_FALLBACK, 32'h2AA_155 + eye);
      apb_write(base + EYE_IRQ_ENABLE, 32'hFF);
      apb_write(base + EYE_COMMIT, 32'h1);
    end
    apb_write(REG_CTRL, CTRL_RUN);
  endtask

  // Counters of both eyes, for the log only
  task automatic report_counters(input string when);
    int index[5] = '{0, 2, 9, 11, 19};
    logic [31:0] value[2][5];
    for (int eye = 0; eye < 2; eye++) begin
      for (int k = 0; k < 5; k++) begin
        @(negedge clk_core);
        apb_setup(1'b0, 16'h1000 * (eye + 1) + 16'h400 + 16'(4 * index[k]), '0);
        @(negedge clk_core);
        penable = 1'b1;
        #(CORE_PERIOD / 2 - 10);
        value[eye][k] = prdata;
        @(negedge clk_core);
        psel    = 1'b0;
        penable = 1'b0;
      end
    end
    $display("reset test: %s: frames %0d %0d, underflows %0d %0d, quads %0d %0d", when,
             value[0][0], value[1][0], value[0][1], value[1][1], value[0][4], value[1][4]);
    $display("reset test: %s: tile reads %0d %0d, header reads %0d %0d", when, value[0][2],
             value[1][2], value[0][3], value[1][3]);
  endtask

  task automatic wait_frames(input int frames);
    int target0 = valid_clocks[0] + frames * FRAME_VALID_CLOCKS;
    int target1 = valid_clocks[1] + frames * FRAME_VALID_CLOCKS;
    while (valid_clocks[0] < target0 || valid_clocks[1] < target1) @(negedge clk_core);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    // Control run with both resets withheld: the same checks must then see
    // unknown outputs, which shows that they can fail
    if ($test$plusargs("withhold_reset")) begin
      rst_core_n = 1'b1;
      rst_disp_n = 1'b1;
      $display("reset test: control run with both resets withheld");
      repeat (2 * RESET_CLOCKS) @(negedge clk_core);
      power_on = 1'b0;
      checking = 1'b1;
      repeat (CONTROL_CLOCKS) @(negedge clk_core);
      finish_test();
    end

    $display("reset test: both resets from X, %0d clocks of both domains", RESET_CLOCKS);

    // Power-on: both resets held, then the display reset released and an
    // access placed in the first clock after the core reset
    while (disp_edges_in_disp_reset < RESET_CLOCKS) @(negedge clk_disp);
    @(negedge clk_disp);
    rst_disp_n = 1'b1;
    release_core_with_read(REG_ID, ID_VALUE, "ID read in the first clock after power-on");
    power_on = 1'b0;
    checking = 1'b1;
    apb_read(REG_VERSION, VERSION_VALUE, 1'b1, 1'b0, "VERSION read");
    apb_read(REG_CTRL, 32'h0, 1'b1, 1'b0, "CTRL reset value");
    apb_read(REG_UNMAPPED, 32'h0, 1'b1, 1'b1, "unmapped read");
    repeat (32) @(negedge clk_core);
    if (m0_arvalid !== 1'b0 || m1_arvalid !== 1'b0)
      fail("AXI read requested with the eyes disabled");
    if ($test$plusargs("power_on_only")) begin
      repeat (POWER_ON_CLOCKS) @(negedge clk_core);
      finish_test();
    end

    // Both eyes streaming from the responder
    program_block();
    wait_frames(1);
    $display("reset test: %0d and %0d reads, %0d and %0d valid clocks before the display reset",
             requests[0], requests[1], valid_clocks[0], valid_clocks[1]);
    if (requests[0] == 0 || requests[1] == 0) fail("an eye issued no AXI read");
    report_counters("first frame");

    // Display reset alone in an active line
    while (pix0_valid !== 1'b1) @(negedge clk_disp);
    repeat (2) @(negedge clk_disp);
    rst_disp_n = 1'b0;
    while (disp_edges_in_disp_reset < RESET_CLOCKS) @(negedge clk_disp);
    @(negedge clk_disp);
    rst_disp_n = 1'b1;
    @(negedge clk_disp);
    low("pix0_valid", pix0_valid, "in the first clock after the display reset");
    low("pix1_valid", pix1_valid, "in the first clock after the display reset");
    apb_read(REG_CTRL, CTRL_RUN, 1'b1, 1'b0, "CTRL after the display reset");
    wait_frames(1);

    // Core reset alone with reads of both eyes in flight
    while (!(u_mem0.count > 0 && u_mem1.count > 0)) @(negedge clk_core);
    rst_core_n = 1'b0;
    @(negedge clk_core);
    release_core_with_read(REG_CTRL, 32'h0, "CTRL read in the first clock after the core reset");
    apb_read(REG_ID, ID_VALUE, 1'b1, 1'b0, "ID after the core reset");
    repeat (300) @(negedge clk_core);
    if (pix0_valid !== 1'b0 || pix1_valid !== 1'b0)
      fail("stream not idle with DISP_EN cleared by the core reset");

    // The block runs again from software
    program_block();
    wait_frames(1);

    if (overflows[0] + overflows[1] > 0) fail("responder queue overflowed");
    $display("reset test: %0d and %0d reads, %0d and %0d beats,", requests[0], requests[1],
             beats[0], beats[1]);
    $display("reset test: %0d and %0d valid clocks, %0d and %0d frame starts", valid_clocks[0],
             valid_clocks[1], sof_clocks[0], sof_clocks[1]);
    finish_test();
  end

  // Progress and cycle watchdog
  int watchdog_clocks = WATCHDOG_CORE_CLOCKS;
  initial void'($value$plusargs("watchdog=%d", watchdog_clocks));

  always @(posedge clk_core) begin
    if (core_clock % PROGRESS_CLOCKS == 0) $display("reset test: core clock %0d", core_clock);
    if (core_clock >= watchdog_clocks) begin
      fail($sformatf("watchdog: sequence not finished after %0d core clocks", core_clock));
      finish_test();
    end
  end

endmodule
