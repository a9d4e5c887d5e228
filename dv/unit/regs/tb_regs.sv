// ============================================================================
// tb_regs.sv : register file directed test
// ============================================================================

module tb_regs;
  import pa_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int SweepLo = -4;
  localparam int SweepHi = 4;
  localparam int SweepLead = 8;
  localparam int AbortWindow = 64;
  localparam int QuietWindow = 32;

  // ==========================================================================
  // Register map, as given by the specification
  // ==========================================================================
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegHact = 16'h0010;
  localparam logic [15:0] RegHtot = 16'h0014;
  localparam logic [15:0] RegVact = 16'h0018;
  localparam logic [15:0] RegVtot = 16'h001C;
  localparam logic [15:0] RegLatchLead = 16'h0020;

  localparam logic [15:0] EyeCommit = 16'h000;
  localparam logic [15:0] EyePrefetch = 16'h004;
  localparam logic [15:0] EyeEbBaseLo = 16'h010;
  localparam logic [15:0] EyeEbBaseHi = 16'h014;
  localparam logic [15:0] EyeSrcSize = 16'h020;
  localparam logic [15:0] EyeFallback = 16'h02C;
  localparam logic [15:0] EyeMeshCtrl = 16'h038;
  localparam logic [15:0] EyeDither = 16'h03C;
  localparam logic [15:0] EyeLayer2Pos = 16'h070;
  localparam logic [15:0] EyeLayer3Size = 16'h094;
  localparam logic [15:0] EyePoseA = 16'h100;
  localparam logic [15:0] EyePoseTag = 16'h124;
  localparam logic [15:0] EyePoseCommit = 16'h128;
  localparam logic [15:0] EyeCommitted = 16'h12C;
  localparam logic [15:0] EyeLatched0 = 16'h130;
  localparam logic [15:0] EyeLatched1 = 16'h134;
  localparam logic [15:0] EyeIrqStatus = 16'h200;
  localparam logic [15:0] EyeIrqEnable = 16'h204;
  localparam logic [15:0] EyeCntClear = 16'h300;
  localparam logic [15:0] EyeCounter0 = 16'h400;
  localparam logic [15:0] EyeFrames = 16'h400;
  localparam logic [15:0] EyeAborts = 16'h404;
  localparam logic [15:0] EyePoseOverruns = 16'h420;
  localparam logic [15:0] EyeDbgCtrl = 16'h500;
  localparam logic [15:0] EyeDbgAddrLo = 16'h504;
  localparam logic [15:0] EyeDbgAddrHi = 16'h508;
  localparam logic [15:0] EyeDbgData0 = 16'h520;

  function automatic logic [15:0] eye_reg(int eye, logic [15:0] offset);
    return 16'h1000 * 16'(eye + 1) + offset;
  endfunction

  // ==========================================================================
  // Bench
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;
  longint cycles = 0;

  always #1562 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "tb_regs: watchdog expired");
    end
  end

  pa_apb_if apb ();
  pa_cfg_if cfg0 ();
  pa_cfg_if cfg1 ();
  pa_cnt_if cnt0 ();
  pa_cnt_if cnt1 ();
  pa_dbg_if dbg0 ();
  pa_dbg_if dbg1 ();

  logic                                        disp_en;
  disp_cfg_t                                   disp_cfg;
  logic                                        frame_start;
  logic      [ FRAME_NUM_W-1:0]                frame_num;
  logic                                        slice_latch;
  logic      [     SLICE_W-1:0]                latch_slice;
  logic                                        disp_running;
  logic                                        disp_in_reset;
  logic      [    NUM_EYES-1:0]                eye_in_frame;
  logic      [    NUM_EYES-1:0]                irq;
  logic      [NUM_COUNTERS-1:0][CNT_INC_W-1:0] inc0;
  logic      [NUM_COUNTERS-1:0][CNT_INC_W-1:0] inc1;

  pa_regs u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb          (apb),
      .disp_en      (disp_en),
      .disp_cfg     (disp_cfg),
      .frame_start  (frame_start),
      .frame_num    (frame_num),
      .slice_latch  (slice_latch),
      .latch_slice  (latch_slice),
      .disp_running (disp_running),
      .disp_in_reset(disp_in_reset),
      .eye_in_frame (eye_in_frame),
      .cfg0         (cfg0),
      .cfg1         (cfg1),
      .cnt0         (cnt0),
      .cnt1         (cnt1),
      .dbg0         (dbg0),
      .dbg1         (dbg1),
      .irq          (irq)
  );

  pa_counters #(
      .PRESENT(NUM_COUNTERS'((64'(1) << CNT_LISTED) - 1))
  ) u_counters0 (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (eye0_inc),
      .cnt  (cnt0)
  );

  pa_counters #(
      .PRESENT(NUM_COUNTERS'((64'(1) << CNT_LISTED) - 1))
  ) u_counters1 (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (inc1),
      .cnt  (cnt1)
  );

  // ==========================================================================
  // Frame controller of eye 0
  // ==========================================================================
  // Driven from the eye 0 port of the register file, with its events and
  // counts fed back, so that a pose overrun reaches IRQ_STATUS and the
  // counters. The bench plays the coordinate generator.
  pa_frame_if frame0 ();

  logic                                   ctrl_in_frame;
  logic [       IRQ_W-1:0]                ctrl_evt;
  logic                                   ctrl_cnt_frame;
  logic                                   ctrl_cnt_abort;
  logic                                   ctrl_cnt_overrun;
  logic [     SLICE_W-1:0]                coord_slice0;
  logic [NUM_COUNTERS-1:0][CNT_INC_W-1:0] eye0_inc;

  pa_frame_ctrl u_ctrl0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (cfg0.enable),
      .disp_in_reset   (cfg0.disp_in_reset),
      .frame_start     (cfg0.frame_start),
      .frame_num       (cfg0.frame_num),
      .slice_latch     (cfg0.slice_latch),
      .latch_slice     (cfg0.latch_slice),
      .vact            (cfg0.disp.vact),
      .underflow       (1'b0),
      .line_done       (1'b0),
      .frame           (frame0),
      .in_frame        (ctrl_in_frame),
      .evt             (ctrl_evt),
      .cnt_frame       (ctrl_cnt_frame),
      .cnt_abort       (ctrl_cnt_abort),
      .cnt_pose_overrun(ctrl_cnt_overrun)
  );

  assign frame0.coord_slice = coord_slice0;
  assign frame0.coord_done  = 1'b0;
  assign frame0.rd_busy     = 1'b0;
  assign cfg0.evt           = ctrl_evt;

  always_comb begin
    eye0_inc                    = inc0;
    eye0_inc[CNT_FRAMES]        = inc0[CNT_FRAMES] + CNT_INC_W'(ctrl_cnt_frame);
    eye0_inc[CNT_ABORTS]        = inc0[CNT_ABORTS] + CNT_INC_W'(ctrl_cnt_abort);
    eye0_inc[CNT_POSE_OVERRUNS] = inc0[CNT_POSE_OVERRUNS] + CNT_INC_W'(ctrl_cnt_overrun);
  end

  // ==========================================================================
  // Debug responder
  // ==========================================================================
  // Replies a few clocks after the request with data made from the address.
  logic        [DBG_ADDR_W-1:0] dbg_seen_addr;
  dbg_target_e                  dbg_seen_target;
  int                           dbg_delay;

  assign dbg1.req_ready = 1'b1;
  assign dbg1.rsp_valid = 1'b0;
  assign dbg1.rsp_data  = '0;
  assign dbg1.rsp_err   = 1'b0;

  initial begin
    dbg0.req_ready = 1'b0;
    dbg0.rsp_valid = 1'b0;
    dbg0.rsp_data  = '0;
    dbg0.rsp_err   = 1'b0;
    forever begin
      @(posedge clk);
      dbg0.rsp_valid <= 1'b0;
      if (dbg0.req_valid && !dbg0.req_ready) begin
        dbg0.req_ready <= 1'b1;
        dbg_seen_addr   = dbg0.req_addr;
        dbg_seen_target = dbg0.req_target;
        @(posedge clk);
        dbg0.req_ready <= 1'b0;
        repeat (3) @(posedge clk);
        dbg0.rsp_valid <= 1'b1;
        dbg0.rsp_err   <= dbg_seen_target == DBG_HDR_CACHE;
        dbg0.rsp_data  <= {8{dbg_seen_addr[31:0] ^ 32'hA5A5_0000}};
      end
    end
  end

  // ==========================================================================
  // APB manager
  // ==========================================================================
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= write;
    apb.paddr   <= addr;
    apb.pwdata  <= data;
    apb.pstrb   <= write ? strb : 4'b0;
    apb.pprot   <= 3'b010;
    @(posedge clk);
    apb.penable <= 1'b1;
    @(posedge clk);
    while (!apb.pready) @(posedge clk);
    rdata  = apb.prdata;
    slverr = apb.pslverr;
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(1'b1, addr, data, strb, rdata, slverr);
    if (slverr) begin
      errors++;
      $error("tb_regs: write to %h returned pslverr", addr);
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr) begin
      errors++;
      $error("tb_regs: read of %h returned pslverr", addr);
    end
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected) begin
      errors++;
      $error("tb_regs: %s: %h read %h, expected %h", what, addr, data, expected);
    end
  endtask

  task automatic check(input logic condition, input string what);
    if (!condition) begin
      errors++;
      $error("tb_regs: %s", what);
    end
  endtask

  task automatic pulse_frame_start(input logic [FRAME_NUM_W-1:0] number);
    frame_start <= 1'b1;
    frame_num   <= number;
    @(posedge clk);
    frame_start <= 1'b0;
  endtask

  task automatic pulse_latch(input logic [SLICE_W-1:0] slice);
    slice_latch <= 1'b1;
    latch_slice <= slice;
    @(posedge clk);
    slice_latch <= 1'b0;
  endtask

  // ==========================================================================
  // Reset values
  // ==========================================================================
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
  } reset_entry_t;

  task automatic check_reset_values();
    reset_entry_t table_of_values[$];
    eye_cfg_t     expected_cfg;
    table_of_values = '{
        '{RegId, 32'h5041_4C53},
        '{RegVersion, 32'h0001_0000},
        '{RegCtrl, 32'h0},
        '{RegStatus, 32'h0},
        '{RegHact, 32'd768},
        '{RegHtot, 32'd780},
        '{RegVact, 32'd3072},
        '{RegVtot, 32'd3100},
        '{RegLatchLead, 32'd1560}
    };
    for (int e = 0; e < NUM_EYES; e++) begin
      for (logic [15:0] a = 16'h000; a <= 16'h094; a += 4) begin
        if (a == 16'h000 || (a >= 16'h010 && a <= 16'h054) || (a >= 16'h060 && a <= 16'h074) ||
            (a >= 16'h080)) begin
          table_of_values.push_back('{eye_reg(e, a), 32'h0});
        end
      end
      table_of_values.push_back('{eye_reg(e, EyePrefetch), 32'h4});
      for (int k = 0; k < 9; k++) begin
        table_of_values.push_back('{eye_reg(e, EyePoseA + 16'(4 * k)),
                                  (k % 4 == 0) ? 32'h0001_0000 : 32'h0});
      end
      table_of_values.push_back('{eye_reg(e, EyePoseTag), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyePoseCommit), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeCommitted), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeLatched0), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeLatched1), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeIrqStatus), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeIrqEnable), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeCntClear), 32'h0});
      for (int k = 0; k < 32; k++) begin
        table_of_values.push_back('{eye_reg(e, EyeCounter0 + 16'(4 * k)), 32'h0});
      end
      table_of_values.push_back('{eye_reg(e, EyeDbgCtrl), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeDbgAddrLo), 32'h0});
      table_of_values.push_back('{eye_reg(e, EyeDbgAddrHi), 32'h0});
      for (int k = 0; k < 8; k++) begin
        table_of_values.push_back('{eye_reg(e, EyeDbgData0 + 16'(4 * k)), 32'h0});
      end
    end
    foreach (table_of_values[i]) begin
      expect_reg(table_of_values[i].addr, table_of_values[i].value, "reset value");
    end
    expected_cfg         = '0;
    expected_cfg.pf_lead = PF_LEAD_W'(4);
    check(cfg0.cfg == expected_cfg && cfg1.cfg == expected_cfg,
          "active sets not at their reset values");
    check(cfg0.pose[0].tag == '0 && cfg0.pose_valid == '0, "latched table not clear after reset");
    check(irq == '0, "interrupts high after reset");
  endtask

  // ==========================================================================
  // Unmapped addresses and strobes
  // ==========================================================================
  task automatic check_slverr();
    logic [15:0] bad    [$];
    logic [15:0] good   [$];
    logic [31:0] data;
    logic        slverr;
    bad = '{
        16'h0024,
        16'h0100,
        16'h0FFC,
        16'h1008,
        16'h100C,
        16'h1058,
        16'h105C,
        16'h1078,
        16'h1098,
        16'h1138,
        16'h1208,
        16'h1304,
        16'h1480,
        16'h150C,
        16'h151C,
        16'h1540,
        16'h2008,
        16'h3000,
        16'h8000,
        16'hF010
    };
    good = '{
        16'h0000,
        16'h0020,
        16'h1000,
        16'h1004,
        16'h1054,
        16'h1060,
        16'h1094,
        16'h1134,
        16'h1204,
        16'h1300,
        16'h147C,
        16'h1508,
        16'h153C,
        16'h2000,
        16'h253C
    };
    foreach (bad[i]) begin
      apb_access(1'b0, bad[i], '0, 4'h0, data, slverr);
      check(slverr && data == '0, $sformatf(
            "read of unmapped %h: slverr %b data %h", bad[i], slverr, data));
      apb_access(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF, data, slverr);
      check(slverr, $sformatf("write of unmapped %h without slverr", bad[i]));
    end
    foreach (good[i]) begin
      apb_access(1'b0, good[i], '0, 4'h0, data, slverr);
      check(!slverr, $sformatf("read of mapped %h with slverr", good[i]));
    end

    // Unmapped writes left the map untouched, byte addresses ignore bits 1:0
    expect_reg(eye_reg(0, EyeEbBaseLo), 32'h0, "unmapped write leaked");
    expect_reg(RegCtrl, 32'h0, "unmapped write leaked");
    expect_reg(RegId + 16'h3, 32'h5041_4C53, "bits 1:0 of paddr");

    // Read-only registers ignore writes without error
    wr(RegId, 32'h0);
    wr(eye_reg(0, EyeCommitted), 32'hFFFF);
    expect_reg(RegId, 32'h5041_4C53, "ID written");
    expect_reg(eye_reg(0, EyeCommitted), 32'h0, "POSE_COMMITTED written");
  endtask

  task automatic check_strobes();
    wr(eye_reg(0, EyeEbBaseLo), 32'hFFFF_FFFF, 4'b0100);
    expect_reg(eye_reg(0, EyeEbBaseLo), 32'h00FF_0000, "EB_BASE_LO byte 2");
    wr(eye_reg(0, EyeEbBaseLo), 32'h1234_5678, 4'b1001);
    expect_reg(eye_reg(0, EyeEbBaseLo), 32'h12FF_0000, "EB_BASE_LO bytes 0 and 3");
    wr(eye_reg(0, EyeSrcSize), 32'hFFFF_FFFF, 4'b0011);
    expect_reg(eye_reg(0, EyeSrcSize), 32'h0000_1FFF, "SRC_SIZE low half");
    wr(eye_reg(0, EyeSrcSize), 32'h0000_0000, 4'b0001);
    expect_reg(eye_reg(0, EyeSrcSize), 32'h0000_1F00, "SRC_SIZE byte 0");
    wr(eye_reg(0, EyeMeshCtrl), 32'hFFFF_FFFF, 4'b0110);
    expect_reg(eye_reg(0, EyeMeshCtrl), 32'h007F_7F00, "MESH_CTRL reserved bits");
    wr(eye_reg(1, EyeLayer2Pos), 32'hFFFF_FFFF, 4'b1100);
    expect_reg(eye_reg(1, EyeLayer2Pos), 32'h0FFF_0000, "LAYER2_POS upper half");
    wr(eye_reg(1, EyeLayer3Size), 32'h0123_0456, 4'b1111);
    expect_reg(eye_reg(1, EyeLayer3Size), 32'h0123_0056, "LAYER3_SIZE");
    wr(RegHtot, 32'h0000_0ABC, 4'b0010);
    expect_reg(RegHtot, 32'h0000_0A0C, "DISP_HTOT byte 1");
    wr(RegHtot, 32'd780);
    wr(eye_reg(0, EyePoseA + 16'h4), 32'hDEAD_BEEF, 4'b1010);
    expect_reg(eye_reg(0, EyePoseA + 16'h4), 32'hDE00_BE00, "POSE_B strobes");
    wr(eye_reg(0, EyePoseA + 16'h4), 32'h0);

    // COMMIT and POSE_COMMIT need byte 0
    wr(eye_reg(0, EyeCommit), 32'h1, 4'b1110);
    expect_reg(eye_reg(0, EyeCommit), 32'h0, "COMMIT set without byte 0");
    wr(eye_reg(0, EyePoseTag), 32'h0000_BEEF);
    wr(eye_reg(0, EyePoseCommit), 32'h1, 4'b0010);
    expect_reg(eye_reg(0, EyeCommitted), 32'h0, "POSE_COMMIT without byte 0");
    wr(eye_reg(0, EyePoseTag), 32'h0);
    wr(eye_reg(0, EyeEbBaseLo), 32'h0);
    wr(eye_reg(0, EyeSrcSize), 32'h0);
    wr(eye_reg(0, EyeMeshCtrl), 32'h0);
    wr(eye_reg(1, EyeLayer2Pos), 32'h0);
    wr(eye_reg(1, EyeLayer3Size), 32'h0);
  endtask

  // ==========================================================================
  // Commit against the swap cycle
  // ==========================================================================
  // The access phase of the COMMIT write falls offset clocks after the
  // swap cycle. Before it, the set applies at this frame start; in or
  // after it, at the next one.
  task automatic commit_sweep_step(int offset, logic [31:0] value);
    logic [31:0] previous;
    previous = 32'(cfg0.cfg.eb_base[31:0]);
    wr(eye_reg(0, EyeEbBaseLo), value);
    fork
      begin
        repeat (SweepLead) @(posedge clk);
        pulse_frame_start(2'd1);
      end
      begin
        repeat (SweepLead + offset - 1) @(posedge clk);
        wr(eye_reg(0, EyeCommit), 32'h1);
      end
    join
    repeat (3) @(posedge clk);
    if (offset < 0) begin
      check(cfg0.cfg.eb_base[31:0] == value, $sformatf(
            "commit at %0d: set not applied at this frame start", offset));
      expect_reg(eye_reg(0, EyeCommit), 32'h0, $sformatf("commit at %0d: COMMIT left", offset));
    end else begin
      check(cfg0.cfg.eb_base[31:0] == previous, $sformatf(
            "commit at %0d: set applied at this frame start", offset));
      expect_reg(eye_reg(0, EyeCommit), 32'h1, $sformatf("commit at %0d: COMMIT lost", offset));
      pulse_frame_start(2'd2);
      repeat (2) @(posedge clk);
      check(cfg0.cfg.eb_base[31:0] == value, $sformatf(
            "commit at %0d: set not applied at the next frame start", offset));
      expect_reg(eye_reg(0, EyeCommit), 32'h0, $sformatf("commit at %0d: COMMIT left", offset));
    end
    check(cfg1.cfg.eb_base == '0, "eye 1 swapped without a commit");
  endtask

  // A pending register written in the swap cycle belongs to the next set.
  task automatic pending_sweep_step(int offset, logic [31:0] old_value, logic [31:0] new_value);
    wr(eye_reg(0, EyeFallback), old_value);
    wr(eye_reg(0, EyeCommit), 32'h1);
    fork
      begin
        repeat (SweepLead) @(posedge clk);
        pulse_frame_start(2'd3);
      end
      begin
        repeat (SweepLead + offset - 1) @(posedge clk);
        wr(eye_reg(0, EyeFallback), new_value);
      end
    join
    repeat (3) @(posedge clk);
    check(cfg0.cfg.fallback_color == ((offset < 0) ? new_value[29:0] : old_value[29:0]), $sformatf(
          "pending write at %0d: active fallback %h", offset, cfg0.cfg.fallback_color));
    expect_reg(eye_reg(0, EyeFallback), new_value, "pending fallback");
  endtask

  // ==========================================================================
  // Pose commit against the latch cycle
  // ==========================================================================
  task automatic pose_sweep_step(int offset, logic [SLICE_W-1:0] slice, logic [15:0] tag);
    logic [15:0] old_tag;
    logic [31:0] expected;
    rd(eye_reg(0, EyeCommitted), expected);
    old_tag = expected[15:0];
    for (int k = 0; k < 9; k++) begin
      wr(eye_reg(0, EyePoseA + 16'(4 * k)), {tag, 16'(k)});
    end
    wr(eye_reg(0, EyePoseTag), 32'(tag));
    fork
      begin
        repeat (SweepLead) @(posedge clk);
        pulse_latch(slice);
      end
      begin
        repeat (SweepLead + offset - 1) @(posedge clk);
        wr(eye_reg(0, EyePoseCommit), 32'h1);
      end
    join
    repeat (3) @(posedge clk);
    expected = {1'b1, 7'b0, slice, (offset < 0) ? tag : old_tag};
    expect_reg(eye_reg(0, slice[0] ? EyeLatched1 : EyeLatched0), expected, $sformatf(
               "pose commit at %0d", offset));
    check(
        cfg0.pose[slice[0]].tag == expected[15:0] && cfg0.pose_slice[slice[0]] == slice &&
          cfg0.pose_valid[slice[0]],
        $sformatf("pose commit at %0d: table entry", offset));
    if (offset < 0) begin
      check(cfg0.pose[slice[0]].hom.a == {tag, 16'd0} && cfg0.pose[slice[0]].hom.i == {tag, 16'd8},
            $sformatf("pose commit at %0d: coefficients", offset));
    end
    expect_reg(eye_reg(0, EyeCommitted), 32'(tag), "POSE_COMMITTED");

    // The next latch takes the new pose
    pulse_latch(slice + 1'b1);
    repeat (2) @(posedge clk);
    check(cfg0.pose[!slice[0]].tag == tag && cfg0.pose_slice[!slice[0]] == slice + 1'b1, $sformatf(
          "pose commit at %0d: next slice", offset));
    check(cfg0.pose[!slice[0]].hom.e == {tag, 16'd4}, "coefficients of the next slice");
  endtask

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  task automatic check_irq();
    wr(eye_reg(1, EyeIrqStatus), 32'hFF);
    expect_reg(eye_reg(1, EyeIrqStatus), 32'h0, "IRQ_STATUS previous test");
    wr(eye_reg(1, EyeIrqEnable), 32'h0000_0002);
    check(irq == 2'b00, "irq without status");

    // Event alone sets the bit and raises the level one clock later
    cfg1.evt <= 8'h02;
    @(posedge clk);
    cfg1.evt <= 8'h00;
    @(posedge clk);
    #1 check(irq == 2'b10, "irq after enabled event");
    expect_reg(eye_reg(1, EyeIrqStatus), 32'h2, "IRQ_STATUS after event");

    // Clear and a new event in the same clock: the bit stays set
    fork
      begin
        @(posedge clk);
        cfg1.evt <= 8'h02;
        @(posedge clk);
        cfg1.evt <= 8'h00;
      end
      wr(eye_reg(1, EyeIrqStatus), 32'h2);
    join
    expect_reg(eye_reg(1, EyeIrqStatus), 32'h2, "W1C lost a simultaneous event");
    check(irq == 2'b10, "irq dropped on a simultaneous event");

    // Clear and an event on another bit in the same clock
    fork
      begin
        @(posedge clk);
        cfg1.evt <= 8'h10;
        @(posedge clk);
        cfg1.evt <= 8'h00;
      end
      wr(eye_reg(1, EyeIrqStatus), 32'h2);
    join
    expect_reg(eye_reg(1, EyeIrqStatus), 32'h10, "W1C with an event on another bit");
    @(posedge clk);
    #1 check(irq == 2'b00, "irq with only a disabled bit set");

    // Byte 0 strobe off clears nothing
    wr(eye_reg(1, EyeIrqStatus), 32'hFF, 4'b1110);
    expect_reg(eye_reg(1, EyeIrqStatus), 32'h10, "W1C without byte 0");
    wr(eye_reg(1, EyeIrqStatus), 32'hFF);
    expect_reg(eye_reg(1, EyeIrqStatus), 32'h0, "W1C of every bit");

    // Frame start and slice latch set their own bits in both eyes
    pulse_frame_start(2'd0);
    pulse_latch(8'd0);
    repeat (2) @(posedge clk);
    expect_reg(eye_reg(0, EyeIrqStatus), 32'hC0, "FRAME_START and SLICE_LATCH, eye 0");
    expect_reg(eye_reg(1, EyeIrqStatus), 32'hC0, "FRAME_START and SLICE_LATCH, eye 1");
    wr(eye_reg(0, EyeIrqStatus), 32'hFF);
    wr(eye_reg(1, EyeIrqStatus), 32'hFF);
    wr(eye_reg(1, EyeIrqEnable), 32'h0);
  endtask

  // ==========================================================================
  // Counters and debug window
  // ==========================================================================
  task automatic check_counters();
    wr(eye_reg(0, EyeCntClear), 32'h1);
    for (int n = 0; n < 5; n++) begin
      inc0                       <= '0;
      inc0[CNT_FRAMES]           <= CNT_INC_W'(1);
      inc0[CNT_UNDERFLOW_PIXELS] <= CNT_INC_W'(QUAD_PIX);
      inc0[CNT_LOOKUPS]          <= CNT_INC_W'(2);
      inc0[CNT_QUADS_OUT]        <= CNT_INC_W'(1);
      inc0[CNT_LISTED]           <= CNT_INC_W'(3);
      @(posedge clk);
      inc0 <= '0;
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    expect_reg(eye_reg(0, EyeCounter0), 32'd5, "FRAMES counter");
    expect_reg(eye_reg(0, EyeCounter0 + 16'd12), 32'd20, "UNDERFLOW_PIXELS counter");
    expect_reg(eye_reg(0, EyeCounter0 + 16'd56), 32'd10, "LOOKUPS counter, two per clock");
    expect_reg(eye_reg(0, EyeCounter0 + 16'd76), 32'd5, "QUADS_OUT counter");
    expect_reg(eye_reg(0, EyeCounter0 + 16'd92), 32'd0, "unlisted counter");
    expect_reg(eye_reg(1, EyeCounter0), 32'd0, "eye 1 counter");

    // Clear in the same clock as an increment leaves zero
    fork
      begin
        @(posedge clk);
        inc0[CNT_FRAMES] <= CNT_INC_W'(1);
        @(posedge clk);
        inc0 <= '0;
      end
      wr(eye_reg(0, EyeCntClear), 32'h1);
    join
    repeat (3) @(posedge clk);
    expect_reg(eye_reg(0, EyeCounter0), 32'd0, "clear with an increment");
  endtask

  task automatic check_debug();
    logic [31:0] data;
    wr(eye_reg(0, EyeDbgAddrLo), 32'h1234_5660);
    wr(eye_reg(0, EyeDbgAddrHi), 32'h0000_00AB);
    wr(eye_reg(0, EyeDbgCtrl), 32'h0000_0001);
    rd(eye_reg(0, EyeDbgCtrl), data);
    check(data[8] && !data[9], $sformatf("DBG_CTRL while busy %h", data));
    // START while BUSY is ignored
    wr(eye_reg(0, EyeDbgCtrl), 32'h0000_0031);
    repeat (10) @(posedge clk);
    check(dbg_seen_addr == 40'hAB_1234_5660 && dbg_seen_target == DBG_MEMORY,
          "debug request address or target");
    expect_reg(eye_reg(0, EyeDbgCtrl), 32'h0000_0230, "DBG_CTRL done");
    expect_reg(eye_reg(0, EyeDbgData0 + 16'd28), 32'h1234_5660 ^ 32'hA5A5_0000, "DBG_DATA7");
    wr(eye_reg(0, EyeDbgCtrl), 32'h0000_0031);
    repeat (10) @(posedge clk);
    check(dbg_seen_target == DBG_HDR_CACHE, "second debug target");
    expect_reg(eye_reg(0, EyeDbgCtrl), 32'h0000_0630, "DBG_CTRL error");
  endtask

  // ==========================================================================
  // Pose overrun
  // ==========================================================================
  task automatic commit_pose(input logic [15:0] tag);
    wr(eye_reg(0, EyePoseA), {tag, 16'h0001});
    wr(eye_reg(0, EyePoseTag), 32'(tag));
    wr(eye_reg(0, EyePoseCommit), 32'h1);
  endtask

  task automatic start_eye0_frame(input logic [FRAME_NUM_W-1:0] number, input string what);
    logic [31:0] entry;
    int          count;
    coord_slice0 <= '0;
    pulse_frame_start(number);
    count = 0;
    while (!frame0.run && count < AbortWindow) begin
      @(posedge clk);
      count++;
    end
    check(frame0.run && !frame0.abort, $sformatf("%s: frame did not start", what));

    // Valid bits of both entries cleared at frame start
    rd(eye_reg(0, EyeLatched0), entry);
    check(!entry[31], $sformatf("%s: entry 0 valid after frame start", what));
    rd(eye_reg(0, EyeLatched1), entry);
    check(!entry[31], $sformatf("%s: entry 1 valid after frame start", what));
  endtask

  // Latch of a slice that finds its entry free. The entry takes the pose.
  task automatic latch_clean(input logic [SLICE_W-1:0] slice, input logic [15:0] tag,
                             input string what);
    logic [31:0] status;
    commit_pose(tag);
    pulse_latch(slice);
    repeat (QuietWindow) begin
      @(posedge clk);
      check(frame0.run && !frame0.abort, $sformatf("%s: frame aborted", what));
    end
    rd(eye_reg(0, EyeIrqStatus), status);
    check(!status[IRQ_POSE_OVERRUN], $sformatf("%s: IRQ_STATUS %h", what, status));
    expect_reg(eye_reg(0, slice[0] ? EyeLatched1 : EyeLatched0), {1'b1, 7'b0, slice, tag},
               $sformatf("%s: table entry", what));
  endtask

  // Latch of a slice whose entry still belongs to slice - 2
  task automatic latch_overrun(input logic [SLICE_W-1:0] slice, input logic [15:0] tag,
                               input logic irq_expected, input string what);
    logic [31:0] status;
    logic [31:0] entry;
    int          count;
    int          written;
    wr(eye_reg(0, EyeIrqStatus), 32'hFF);
    commit_pose(tag);
    check(irq == 2'b00, $sformatf("%s: irq high before the overrun", what));
    pulse_latch(slice);
    count   = 0;
    written = -1;
    while (!frame0.abort && count < AbortWindow) begin
      @(posedge clk);
      count++;
      if (written < 0 && cfg0.pose_slice[slice[0]] == slice) written = count;
    end
    check(frame0.abort, $sformatf("%s: frame not aborted within %0d clocks", what, AbortWindow));
    $display("tb_regs: %s: abort %0d and entry write %0d clocks after the latch cycle", what,
             count, written);
    repeat (4) @(posedge clk);
    check(!frame0.run && !ctrl_in_frame, $sformatf("%s: eye still in the frame", what));
    rd(eye_reg(0, EyeIrqStatus), status);
    check(status[5:0] == 6'(1 << IRQ_POSE_OVERRUN), $sformatf(
          "%s: IRQ_STATUS %h, expected POSE_OVERRUN alone in bits 5:0", what, status));
    check(irq == {1'b0, irq_expected}, $sformatf(
          "%s: irq %b, expected %b", what, irq, {1'b0, irq_expected}));

    // Whether the overrunning latch writes its entry is left open, so the
    // entry is only reported.
    rd(eye_reg(0, slice[0] ? EyeLatched1 : EyeLatched0), entry);
    $display("tb_regs: %s: POSE_LATCHED%0d reads %h after the overrun", what, slice[0], entry);
  endtask

  task automatic check_pose_overrun();
    logic [31:0] status;
    wr(RegCtrl, 32'h3);
    wr(eye_reg(0, EyeIrqEnable), 32'(1 << IRQ_POSE_OVERRUN));
    wr(eye_reg(0, EyeIrqStatus), 32'hFF);
    wr(eye_reg(0, EyeCntClear), 32'h1);

    // Frame A: slice 0 finished in the clock before the latch of slice 2,
    // then slice 1 held across the latch of slice 3
    start_eye0_frame(2'd0, "frame A");
    latch_clean(SLICE_W'(0), 16'hA000, "frame A slice 0");
    latch_clean(SLICE_W'(1), 16'hA001, "frame A slice 1, generator in slice 0");
    commit_pose(16'hA002);
    coord_slice0 <= SLICE_W'(1);
    pulse_latch(SLICE_W'(2));
    repeat (QuietWindow) begin
      @(posedge clk);
      check(frame0.run && !frame0.abort, "frame A slice 2: frame aborted");
    end
    expect_reg(eye_reg(0, EyeLatched0), {1'b1, 7'b0, SLICE_W'(2), 16'hA002},
               "frame A slice 2: table entry");
    expect_reg(eye_reg(0, EyePoseOverruns), 32'd0, "frame A slice 2: POSE_OVERRUNS");
    expect_reg(eye_reg(0, EyeAborts), 32'd0, "frame A slice 2: ABORTS");
    rd(eye_reg(0, EyeIrqStatus), status);
    check(status[5:0] == '0, $sformatf("frame A slice 2: IRQ_STATUS %h", status));
    check(irq == 2'b00, "frame A slice 2: irq high");

    latch_overrun(SLICE_W'(3), 16'hA003, 1'b1, "frame A slice 3");
    expect_reg(eye_reg(0, EyePoseOverruns), 32'd1, "frame A slice 3: POSE_OVERRUNS");
    expect_reg(eye_reg(0, EyeAborts), 32'd1, "frame A slice 3: ABORTS");

    // A later latch in the aborted frame aborts nothing
    commit_pose(16'hA004);
    pulse_latch(SLICE_W'(4));
    repeat (QuietWindow) @(posedge clk);
    expect_reg(eye_reg(0, EyePoseOverruns), 32'd1, "frame A slice 4: POSE_OVERRUNS");
    expect_reg(eye_reg(0, EyeAborts), 32'd1, "frame A slice 4: ABORTS");

    wr(eye_reg(0, EyeIrqStatus), 32'(1 << IRQ_POSE_OVERRUN));
    @(posedge clk);
    #1 check(irq == 2'b00, "irq high after POSE_OVERRUN was cleared");

    // Frame B: slice 0 held across the latch of slice 2, interrupt masked
    wr(eye_reg(0, EyeIrqEnable), 32'h0);
    start_eye0_frame(2'd1, "frame B");
    latch_clean(SLICE_W'(0), 16'hB000, "frame B slice 0");
    latch_clean(SLICE_W'(1), 16'hB001, "frame B slice 1, generator in slice 0");
    latch_overrun(SLICE_W'(2), 16'hB002, 1'b0, "frame B slice 2");
    expect_reg(eye_reg(0, EyePoseOverruns), 32'd2, "frame B slice 2: POSE_OVERRUNS");
    expect_reg(eye_reg(0, EyeAborts), 32'd2, "frame B slice 2: ABORTS");

    // Frame C: slice 0 finished in the clock after the latch cycle of slice 2
    wr(eye_reg(0, EyeIrqStatus), 32'hFF);
    start_eye0_frame(2'd2, "frame C");
    latch_clean(SLICE_W'(0), 16'hC000, "frame C slice 0");
    latch_clean(SLICE_W'(1), 16'hC001, "frame C slice 1, generator in slice 0");
    fork
      latch_overrun(SLICE_W'(2), 16'hC002, 1'b0, "frame C slice 2, slice 0 finished late");
      begin
        @(posedge clk iff slice_latch);
        @(posedge clk);
        coord_slice0 <= SLICE_W'(1);
      end
    join
    expect_reg(eye_reg(0, EyePoseOverruns), 32'd3, "frame C slice 2: POSE_OVERRUNS");
    expect_reg(eye_reg(0, EyeAborts), 32'd3, "frame C slice 2: ABORTS");

    // Frame D runs normally after the overruns, then EYE0_EN is cleared
    wr(eye_reg(0, EyeIrqStatus), 32'hFF);
    start_eye0_frame(2'd3, "frame D");
    latch_clean(SLICE_W'(0), 16'hD000, "frame D slice 0");
    expect_reg(eye_reg(0, EyeFrames), 32'd4, "FRAMES");
    wr(RegCtrl, 32'h0);
    repeat (QuietWindow) @(posedge clk);
    check(frame0.abort && !frame0.run, "frame D: disable did not abort");
    expect_reg(eye_reg(0, EyeAborts), 32'd4, "frame D: ABORTS after disable");
    expect_reg(eye_reg(0, EyePoseOverruns), 32'd3, "frame D: POSE_OVERRUNS after disable");
    expect_reg(eye_reg(0, EyeIrqStatus), 32'hC0, "frame D: IRQ_STATUS after disable");

    wr(eye_reg(0, EyeIrqStatus), 32'hFF);
    wr(eye_reg(0, EyeIrqEnable), 32'h0);
    coord_slice0 <= '0;
  endtask

  // ==========================================================================
  // Reset in mid-traffic and the first access after it
  // ==========================================================================
  task automatic check_reset_access();
    logic [31:0] data;
    logic        slverr;
    wr(RegCtrl, 32'h7);
    wr(eye_reg(0, EyeCommit), 32'h1);
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= 1'b1;
    apb.paddr   <= RegCtrl;
    apb.pwdata  <= 32'h0;
    apb.pstrb   <= 4'hF;
    @(posedge clk);
    rst_n       <= 1'b0;
    apb.penable <= 1'b1;
    repeat (10) begin
      @(posedge clk);
      #1 check(!apb.pready, "pready high in reset");
    end
    apb.penable <= 1'b0;
    apb.pwrite  <= 1'b0;
    apb.paddr   <= RegId;
    rst_n       <= 1'b1;
    @(posedge clk);
    apb.penable <= 1'b1;
    @(posedge clk);
    data   = apb.prdata;
    slverr = apb.pslverr;
    check(apb.pready && !slverr && data == 32'h5041_4C53, "first access after reset");
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    expect_reg(RegCtrl, 32'h0, "CTRL after reset");
    expect_reg(eye_reg(0, EyeCommit), 32'h0, "COMMIT after reset");
    check(disp_en == 1'b0 && cfg0.enable == 1'b0, "enables after reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n         = 1'b0;
    apb.psel      = 1'b0;
    apb.penable   = 1'b0;
    apb.pwrite    = 1'b0;
    apb.paddr     = '0;
    apb.pwdata    = '0;
    apb.pstrb     = '0;
    apb.pprot     = '0;
    frame_start   = 1'b0;
    frame_num     = '0;
    slice_latch   = 1'b0;
    latch_slice   = '0;
    disp_running  = 1'b0;
    disp_in_reset = 1'b0;
    eye_in_frame  = '0;
    inc0          = '0;
    inc1          = '0;
    cfg1.evt      = '0;
    coord_slice0  = '0;
    repeat (10) @(posedge clk);
    check(!apb.pready, "pready high in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    check_reset_values();
    check_slverr();
    check_strobes();

    for (int offset = SweepLo; offset <= SweepHi; offset++) begin
      commit_sweep_step(offset, 32'h0100_0000 + 32'(offset + 16) * 32'h100);
    end
    for (int offset = SweepLo; offset <= SweepHi; offset++) begin
      pending_sweep_step(offset, 32'h0000_0155 + 32'(offset + 16),
                         32'h2AA0_0000 + 32'(offset + 16));
    end
    for (int offset = SweepLo; offset <= SweepHi; offset++) begin
      pose_sweep_step(offset, SLICE_W'(2 * (offset + 8)), 16'h1000 + 16'(offset + 16));
    end
    pose_sweep_step(0, SLICE_W'(255), 16'h7777);

    // Status and enables
    disp_running = 1'b1;
    eye_in_frame = 2'b10;
    expect_reg(RegStatus, 32'h5, "STATUS");
    wr(RegCtrl, 32'h5);
    check(disp_en && !cfg0.enable && cfg1.enable, "CTRL outputs");
    wr(RegCtrl, 32'h0);
    disp_running = 1'b0;
    eye_in_frame = 2'b00;

    check_irq();
    check_counters();
    check_debug();
    check_pose_overrun();
    check_reset_access();

    if (errors == 0) begin
      $display("tb_regs: PASS");
    end else begin
      $fatal(1, "tb_regs: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
