// ============================================================================
// tb_gates_reset.sv : netlist reset test started from X
// ============================================================================

`timescale 1ps / 1ps

module tb_gates_reset;

  localparam int CORE_PERIOD = 3125;
  localparam int DISP_PERIOD = 4310;
  localparam int RESET_CLOCKS = 8;
  localparam int DISP_EN_CLOCKS = 4;
  localparam int ERROR_LIMIT = 40;
  localparam int CONTROL_CLOCKS = 64;
  localparam int PROGRESS_CLOCKS = 500;
  localparam int POWER_ON_CLOCKS = 256;
  localparam int SETUP_CLOCKS = 600;

  // Smallest legal window whose lines are still long enough for the first
  // quads to arrive between the slice latch and the first active line
  localparam int HACT = 4;
  localparam int HTOT = 48;
  localparam int VACT = 32;
  localparam int VTOT = 36;
  localparam int LEAD = 96;
  localparam int SOURCE_WIDTH = 16;
  localparam int SOURCE_HEIGHT = 32;
  localparam int FRAME_VALID_CLOCKS = HACT * VACT;
  localparam int FRAME_CORE_CLOCKS = VTOT * HTOT * DISP_PERIOD / CORE_PERIOD + 1;

  // Global registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_DISP_HACT = 16'h0010;
  localparam logic [15:0] REG_DISP_HTOT = 16'h0014;
  localparam logic [15:0] REG_DISP_VACT = 16'h0018;
  localparam logic [15:0] REG_DISP_VTOT = 16'h001C;
  localparam logic [15:0] REG_LATCH_LEAD = 16'h0020;
  localparam logic [15:0] REG_UNMAPPED = 16'h0024;

  // Per-eye registers
  localparam logic [15:0] EYE_COMMIT = 16'h000;
  localparam logic [15:0] EYE_EB_BASE_LO = 16'h010;
  localparam logic [15:0] EYE_HDR_BASE_LO = 16'h018;
  localparam logic [15:0] EYE_SRC_SIZE = 16'h020;
  localparam logic [15:0] EYE_FALLBACK = 16'h02C;
  localparam logic [15:0] EYE_POSE_A = 16'h100;
  localparam logic [15:0] EYE_POSE_TAG = 16'h124;
  localparam logic [15:0] EYE_POSE_COMMIT = 16'h128;
  localparam logic [15:0] EYE_POSE_COMMITTED = 16'h12C;
  localparam logic [15:0] EYE_POSE_LATCHED0 = 16'h130;
  localparam logic [15:0] EYE_IRQ_STATUS = 16'h200;
  localparam logic [15:0] EYE_IRQ_ENABLE = 16'h204;
  localparam logic [15:0] EYE_COUNTER0 = 16'h400;

  localparam logic [31:0] ID_VALUE = 32'h5041_4C53;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] CTRL_RUN = 32'h7;
  localparam logic [31:0] IRQ_FRAME_START = 32'h40;
  localparam logic [31:0] IRQ_SLICE_LATCH = 32'h80;
  localparam logic [31:0] IRQ_EVENTS = 32'h3F;
  localparam logic [31:0] LATCHED_VALID = 32'h8000_0000;

  localparam int CNT_FRAMES = 0;
  localparam int CNT_UNDERFLOWS = 2;
  localparam int CNT_TILE_READS = 9;
  localparam int CNT_HDR_READS = 11;
  localparam int CNT_QUADS_OUT = 19;

  // Roll 5 degrees at scale 1.1 about the centers of output and source,
  // coefficients a to i of the homography
  localparam int POSE_WORDS = 9;
  localparam logic [15:0] POSE_TAG_BASE = 16'h0A50;

  function automatic logic [31:0] pose_word(input int index);
    case (index)
      0: return 32'sd59351;
      1: return -32'sd5193;
      2: return 32'sd126869;
      3: return 32'sd5193;
      4: return 32'sd59351;
      5: return 32'sd56916;
      8: return 32'sd65536;
      default: return 32'sd0;
    endcase
  endfunction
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
  // Output checks
  // ==========================================================================

  int errors = 0;
  int messages = 0;
  int checks = 0;
  bit core_checking = 1'b0;
  bit disp_checking = 1'b0;
  bit power_on = 1'b1;
  int ctrl_clock = -1;
  int valid_clocks[2];
  int sof_clocks[2];
  int sol_clocks[2];
  int eol_clocks[2];
  int colored_quads[2];

  // Listed control outputs, counted one by one for the summary
  localparam int OUTPUTS = 16;
  string output_names[OUTPUTS] = '{
      "pready",
      "pslverr",
      "irq_eye0",
      "irq_eye1",
      "m0_arvalid",
      "m0_rready",
      "m1_arvalid",
      "m1_rready",
      "pix0_valid",
      "pix0_sof",
      "pix0_sol",
      "pix0_eol",
      "pix1_valid",
      "pix1_sof",
      "pix1_sol",
      "pix1_eol"
  };
  int samples[OUTPUTS];
  int unknown_samples[OUTPUTS];
  int first_unknown_clock[OUTPUTS];
  string first_unknown = "";

  task automatic fail(input string text);
    errors++;
    messages++;
    if (messages <= ERROR_LIMIT)
      $display("ERROR %0t ps, core clock %0d: %s", $time, core_clock, text);
  endtask

  task automatic known(input string name, input logic [255:0] value);
    checks++;
    if (^value === 1'bx) fail($sformatf("%s is unknown (%b)", name, value[7:0]));
  endtask

  // Fields sampled while their valid is high, reported once like the
  // control outputs and then counted
  localparam int FIELDS = 4;
  string field_names[FIELDS] = '{"m0 AR fields", "m1 AR fields", "pix0_data", "pix1_data"};
  int unknown_fields[FIELDS];

  task automatic known_field(input int index, input logic [255:0] value);
    checks++;
    if (^value !== 1'bx) return;
    if (unknown_fields[index] == 0)
      fail($sformatf("%s is unknown (%b), reported once", field_names[index], value[7:0]));
    else errors++;
    unknown_fields[index]++;
  endtask

  // The first unknown output is reported with its clock, counted from the
  // CTRL write as well once that has happened. Later unknown samples of an
  // output are counted without a message, so that they do not use up the
  // messages that other checks need.
  task automatic known_output(input int index, input logic value);
    samples[index]++;
    checks++;
    if (value === 1'b0 || value === 1'b1) return;
    if (first_unknown == "") begin
      string after;
      if (ctrl_clock < 0) after = ", before CTRL was written";
      else after = $sformatf(", %0d core clocks after the CTRL write", core_clock - ctrl_clock);
      first_unknown = $sformatf("%s at core clock %0d (%0t ps)%s", output_names[index], core_clock,
                                $time, after);
      $display("reset test: first unknown output %s", first_unknown);
    end
    if (unknown_samples[index] == 0) begin
      first_unknown_clock[index] = core_clock;
      fail($sformatf("%s is unknown (%b)", output_names[index], value));
    end else begin
      errors++;
    end
    unknown_samples[index]++;
  endtask

  task automatic low(input string name, input logic value, input string when);
    checks++;
    if (value !== 1'b0) fail($sformatf("%s is %b %s", name, value, when));
  endtask

  // Every output is registered, so it holds its reset value from the first
  // rising edge sampled in reset. After power-on the outputs start from X,
  // so each domain is checked from the end of its power-on hold, and from
  // then on in every clock.
  always @(negedge clk_core) begin
    if (power_on && !rst_core_n && core_edges_in_core_reset >= RESET_CLOCKS) core_checking = 1'b1;
    if (core_checking) begin
      known_output(0, pready);
      known_output(1, pslverr);
      known_output(2, irq_eye0);
      known_output(3, irq_eye1);
      known_output(4, m0_arvalid);
      known_output(5, m0_rready);
      known_output(6, m1_arvalid);
      known_output(7, m1_rready);
      if (m0_arvalid === 1'b1) known_field(0, {m0_araddr, m0_arid, m0_arlen});
      if (m1_arvalid === 1'b1) known_field(1, {m1_araddr, m1_arid, m1_arlen});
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
    if (power_on && !rst_disp_n && disp_edges_in_disp_reset >= RESET_CLOCKS) disp_checking = 1'b1;
    if (disp_checking) begin
      known_output(8, pix0_valid);
      known_output(9, pix0_sof);
      known_output(10, pix0_sol);
      known_output(11, pix0_eol);
      known_output(12, pix1_valid);
      known_output(13, pix1_sof);
      known_output(14, pix1_sol);
      known_output(15, pix1_eol);
      if (pix0_valid === 1'b1) known_field(2, pix0_data);
      if (pix1_valid === 1'b1) known_field(3, pix1_data);
      count_stream(0, pix0_valid, pix0_sof, pix0_sol, pix0_eol, pix0_data);
      count_stream(1, pix1_valid, pix1_sof, pix1_sol, pix1_eol, pix1_data);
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

  // Every tile reads as black, so a quad of any other color is the fallback
  // color of an underflow or a fault
  task automatic count_stream(input int eye, input logic valid, input logic sof, input logic sol,
                              input logic eol, input logic [119:0] data);
    if (valid !== 1'b1) return;
    valid_clocks[eye]++;
    sof_clocks[eye] += int'(sof === 1'b1);
    sol_clocks[eye] += int'(sol === 1'b1);
    eol_clocks[eye] += int'(eol === 1'b1);
    colored_quads[eye] += int'(data !== '0);
  endtask

  task automatic report_outputs();
    for (int index = 0; index < OUTPUTS; index++) begin
      if (unknown_samples[index] == 0)
        $display(
            "RESET OUTPUT %-10s %s, 0 of %0d samples unknown",
            output_names[index],
            samples[index] > 0 ? "PASS" : "FAIL",
            samples[index]
        );
      else
        $display(
            "RESET OUTPUT %-10s FAIL, %0d of %0d samples unknown, first at core clock %0d",
            output_names[index],
            unknown_samples[index],
            samples[index],
            first_unknown_clock[index]
        );
    end
    for (int index = 0; index < FIELDS; index++) begin
      if (unknown_fields[index] > 0)
        $display(
            "RESET FIELD  %-12s FAIL, %0d samples unknown",
            field_names[index],
            unknown_fields[index]
        );
    end
    if (first_unknown != "") $display("RESET FIRST UNKNOWN %s", first_unknown);
  endtask

  task automatic finish_test();
    report_outputs();
    $display("reset test: %0d checks, %0d errors, %0d core clocks", checks, errors, core_clock);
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
                            input logic expected_error, output logic [31:0] data);
    penable = 1'b1;
    #(CORE_PERIOD / 2 - 10);
    data = prdata;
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
    logic [31:0] data;
    @(negedge clk_core);
    apb_setup(1'b0, address, '0);
    @(negedge clk_core);
    apb_access(what, expected, check_data, expected_error, data);
  endtask

  task automatic apb_read_value(input logic [15:0] address, input string what,
                                output logic [31:0] data);
    @(negedge clk_core);
    apb_setup(1'b0, address, '0);
    @(negedge clk_core);
    apb_access(what, '0, 1'b0, 1'b0, data);
    known(what, data);
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    @(negedge clk_core);
    apb_setup(1'b1, address, data);
    @(negedge clk_core);
    apb_access($sformatf("write %h", address), '0, 1'b0, 1'b0, unused);
  endtask

  // Setup phase in the last clock of the core reset, access phase in the
  // first clock after it
  task automatic release_core_with_read(input logic [15:0] address, input logic [31:0] expected,
                                        input string what);
    logic [31:0] data;
    while (core_edges_in_core_reset < RESET_CLOCKS || disp_edges_in_core_reset < RESET_CLOCKS)
      @(negedge clk_core);
    apb_setup(1'b0, address, '0);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    apb_access(what, expected, 1'b1, 1'b0, data);
  endtask

  // ==========================================================================
  // Programming and frame checks
  // ==========================================================================

  function automatic logic [15:0] eye_base(input int eye);
    return 16'h1000 * 16'(eye + 1);
  endfunction

  // Display timing, both shadow sets, one pose per eye and CTRL
  task automatic program_block(input logic [15:0] tag);
    logic [31:0] data;
    apb_write(REG_DISP_HACT, HACT);
    apb_write(REG_DISP_HTOT, HTOT);
    apb_write(REG_DISP_VACT, VACT);
    apb_write(REG_DISP_VTOT, VTOT);
    apb_write(REG_LATCH_LEAD, LEAD);
    for (int eye = 0; eye < 2; eye++) begin
      apb_write(eye_base(eye) + EYE_EB_BASE_LO, 32'h0010_0000);
      apb_write(eye_base(eye) + EYE_HDR_BASE_LO, 32'h0000_1000);
      apb_write(eye_base(eye) + EYE_SRC_SIZE, SOURCE_WIDTH | (SOURCE_HEIGHT << 16));
      apb_write(eye_base(eye) + EYE_FALLBACK, 32'h2AA_155 + eye);
      apb_write(eye_base(eye) + EYE_IRQ_ENABLE, 32'hFF);
      apb_write(eye_base(eye) + EYE_COMMIT, 32'h1);
      for (int k = 0; k < POSE_WORDS; k++) begin
        apb_write(eye_base(eye) + EYE_POSE_A + 16'(4 * k), pose_word(k));
      end
      apb_write(eye_base(eye) + EYE_POSE_TAG, 32'(tag + 16'(eye)));
      apb_write(eye_base(eye) + EYE_POSE_COMMIT, 32'h1);
      apb_read(eye_base(eye) + EYE_POSE_COMMITTED, 32'(tag + 16'(eye)), 1'b1, 1'b0, $sformatf(
               "eye %0d POSE_COMMITTED", eye));
    end
    apb_write(REG_CTRL, CTRL_RUN);
    ctrl_clock = core_clock;
  endtask

  function automatic int counter_index(input int position);
    case (position)
      0: return CNT_FRAMES;
      1: return CNT_UNDERFLOWS;
      2: return CNT_TILE_READS;
      3: return CNT_HDR_READS;
      default: return CNT_QUADS_OUT;
    endcase
  endfunction

  // After the first frame of a programmed block: the pose of slice 0 was
  // latched, the frame and latch events were raised without an error or
  // underflow, the interrupts follow, the frame streamed black quads only
  // and the counters saw reads, headers and every quad of the frame
  task automatic check_frame(input string when, input logic [15:0] tag);
    string        name;
    logic  [31:0] data;
    logic  [31:0] value[2] [5];
    logic         irq  [2];
    irq[0] = irq_eye0;
    irq[1] = irq_eye1;
    for (int eye = 0; eye < 2; eye++) begin
      apb_read(eye_base(eye) + EYE_POSE_LATCHED0, LATCHED_VALID | 32'(tag + 16'(eye)), 1'b1, 1'b0,
               $sformatf("eye %0d POSE_LATCHED0 %s", eye, when));
      apb_read_value(eye_base(eye) + EYE_IRQ_STATUS, $sformatf("eye %0d IRQ_STATUS", eye), data);
      if ((data & (IRQ_FRAME_START | IRQ_SLICE_LATCH)) != (IRQ_FRAME_START | IRQ_SLICE_LATCH))
        fail($sformatf(
             "eye %0d IRQ_STATUS %h %s, frame start or slice latch missing", eye, data, when));
      if ((data & IRQ_EVENTS) != 0)
        fail($sformatf("eye %0d IRQ_STATUS %h %s, error or underflow raised", eye, data, when));
      if (irq[eye] !== 1'b1)
        fail($sformatf("irq_eye%0d is %b %s with enabled status bits set", eye, irq[eye], when));
      // Icarus 13 crashes on an element of a local two-dimensional array
      // passed as an output argument, so each value goes through data
      for (int k = 0; k < 5; k++) begin
        name = $sformatf("eye %0d counter %0d", eye, counter_index(k));
        apb_read_value(eye_base(eye) + EYE_COUNTER0 + 16'(4 * counter_index(k)), name, data);
        value[eye][k] = data;
      end
      if (value[eye][0] == 0) fail($sformatf("eye %0d FRAMES is 0 %s", eye, when));
      if (value[eye][1] != 0)
        fail($sformatf("eye %0d UNDERFLOWS is %0d %s", eye, value[eye][1], when));
      if (value[eye][2] == 0 || value[eye][3] == 0)
        fail($sformatf("eye %0d read no tile or no header %s", eye, when));
      if (value[eye][4] < FRAME_VALID_CLOCKS)
        fail($sformatf(
             "eye %0d QUADS_OUT is %0d %s, below the %0d quads of a frame",
             eye,
             value[eye][4],
             when,
             FRAME_VALID_CLOCKS
             ));
      if (colored_quads[eye] != 0)
        fail($sformatf("eye %0d streamed %0d quads other than black", eye, colored_quads[eye]));
    end
    $display("reset test: %s: frames %0d %0d, underflows %0d %0d, quads %0d %0d", when,
             value[0][0], value[1][0], value[0][1], value[1][1], value[0][4], value[1][4]);
    $display("reset test: %s: tile reads %0d %0d, header reads %0d %0d", when, value[0][2],
             value[1][2], value[0][3], value[1][3]);
  endtask

  // Whole frames of both eyes, each with one frame and VACT line markers
  task automatic wait_frames(input int frames);
    int target0 = valid_clocks[0] + frames * FRAME_VALID_CLOCKS;
    int target1 = valid_clocks[1] + frames * FRAME_VALID_CLOCKS;
    int sof[2];
    int sol[2];
    int eol[2];
    for (int eye = 0; eye < 2; eye++) begin
      sof[eye] = sof_clocks[eye];
      sol[eye] = sol_clocks[eye];
      eol[eye] = eol_clocks[eye];
    end
    while (valid_clocks[0] < target0 || valid_clocks[1] < target1) @(negedge clk_core);
    repeat (2) @(negedge clk_disp);
    for (int eye = 0; eye < 2; eye++) begin
      if (sof_clocks[eye] - sof[eye] != frames || sol_clocks[eye] - sol[eye] != frames * VACT ||
          eol_clocks[eye] - eol[eye] != frames * VACT)
        fail($sformatf(
             "eye %0d streamed %0d frame and %0d and %0d line markers in %0d frames",
             eye,
             sof_clocks[eye] - sof[eye],
             sol_clocks[eye] - sol[eye],
             eol_clocks[eye] - eol[eye],
             frames
             ));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int frames = 1;
  initial void'($value$plusargs("frames=%d", frames));

  initial begin
    // Control run with both resets withheld: the same checks must then see
    // unknown outputs, which shows that they can fail
    if ($test$plusargs("withhold_reset")) begin
      rst_core_n = 1'b1;
      rst_disp_n = 1'b1;
      $display("reset test: control run with both resets withheld");
      repeat (2 * RESET_CLOCKS) @(negedge clk_core);
      power_on = 1'b0;
      core_checking = 1'b1;
      disp_checking = 1'b1;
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
    program_block(POSE_TAG_BASE);
    $display("reset test: CTRL written at core clock %0d, %0d frames of both eyes", ctrl_clock,
             frames);
    wait_frames(frames);
    if (requests[0] == 0 || requests[1] == 0) fail("an eye issued no AXI read");
    check_frame("after the first frames", POSE_TAG_BASE);

    // Each domain reset alone, then the block programmed again
    if ($test$plusargs("domain_resets")) begin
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
      for (int eye = 0; eye < 2; eye++) colored_quads[eye] = 0;
      program_block(POSE_TAG_BASE + 16'h10);
      wait_frames(1);
      check_frame("after the core reset", POSE_TAG_BASE + 16'h10);
    end

    if (overflows[0] + overflows[1] > 0) fail("responder queue overflowed");
    $display("reset test: %0d and %0d reads, %0d and %0d beats,", requests[0], requests[1],
             beats[0], beats[1]);
    $display("reset test: %0d and %0d valid clocks, %0d and %0d frame starts", valid_clocks[0],
             valid_clocks[1], sof_clocks[0], sof_clocks[1]);
    finish_test();
  end

  // ==========================================================================
  // Progress and watchdog
  // ==========================================================================

  // One frame of margin over the sequence, or the given number of clocks
  int watchdog_clocks;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_clocks))
      watchdog_clocks = SETUP_CLOCKS + POWER_ON_CLOCKS + (frames + 1 + ($test$plusargs(
          "domain_resets"
      ) ? 4 : 0)) * FRAME_CORE_CLOCKS;
  end

  always @(posedge clk_core) begin
    if (core_clock % PROGRESS_CLOCKS == 0) $display("reset test: core clock %0d", core_clock);
    if (core_clock >= watchdog_clocks) begin
      fail($sformatf("watchdog: sequence not finished after %0d core clocks", core_clock));
      finish_test();
    end
  end

endmodule
