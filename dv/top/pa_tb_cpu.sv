// ============================================================================
// pa_tb_cpu.sv : APB manager and software model of the host CPU
// ============================================================================

module pa_tb_cpu
  import pa_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_core_n,
    input  logic        rst_disp_n,
    input  logic        irq_eye0,
    input  logic        irq_eye1,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // ==========================================================================
  // Parameters and state
  // ==========================================================================

  localparam int OWNER_NONE = 0;
  localparam int OWNER_MAIN = 1;
  localparam int OWNER_FRAME = 2;
  localparam int OWNER_ISR = 3;
  localparam int OWNER_POSE = 5;
  localparam int OWNER_TOGGLE = 7;
  localparam int OWNER_SHADOW = 9;
  localparam int OWNER_COUNTERS = 11;
  localparam int OWNER_DEBUG = 12;
  localparam int OWNER_BLANK = 13;
  localparam int OWNER_RESTART = 14;
  localparam int OWNER_PROBE = 15;
  localparam int OWNER_ENABLE = 17;
  localparam int OWNER_SWEEP = 19;

  // A commit this far ahead of the display latch event must be latched
  localparam longint LATCH_MARGIN_PS = 8 * DISP_PERIOD_PS;
  localparam longint P = CORE_PERIOD_PS;
  localparam int STAGE_CLOCKS = 48;
  localparam int GRAB_CLOCKS = 8;
  localparam int HOLD_CLOCKS = 160;
  localparam int ENABLE_SETTLE_CLOCKS = 96;
  // irq_eye is registered from IRQ_STATUS and IRQ_ENABLE
  localparam int ENABLE_SETTLE_IRQ = 3;
  // With an enable other than all bits, IRQ_STATUS is polled at this period
  localparam int POLL_CLOCKS = 64;
  localparam bit [31:0] IRQ_LATCH_ONLY = 32'h1 << IRQ_SLICE_LATCH;

  class pa_tb_commit_log;
    longint time_ps[$];
    int tag[$];
  endclass

  int bus_owner;
  int epoch;
  bit programmed;
  bit [31:0] ctrl_value;
  pa_tb_rng rng;
  pa_tb_commit_log commits[EYES];
  bit pose_done[int];
  int slice_tag[int];
  int slice_count[int];
  longint irq_rise_ps[EYES];
  longint latch_delay_ps[EYES];
  bit latch_calibrated[EYES];
  logic irq_prev[EYES];
  longint frame_irq_ps[int];
  bit [31:0] counter_last[EYES][COUNTERS];
  longint counter_delta[int];
  bit counters_cleared[EYES];
  int slices_fd[EYES];
  int counters_fd[EYES];
  int commits_fd[EYES];
  bit pending_commit[EYES];
  longint shadow_commit_ps[int];
  logic core_seen;
  longint core_reset_ps;

  // Interrupt enables as written, and every rising edge of each irq_eye
  bit [31:0] irq_enable[EYES];
  longint irq_enable_ps[EYES];
  longint irq_rises[EYES][$];
  logic [2:0] irq_history[EYES];

  function automatic logic irq_of(int eye);
    return eye == 0 ? irq_eye0 : irq_eye1;
  endfunction

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    bus_owner = OWNER_NONE;
    epoch = 0;
    programmed = 1'b0;
    ctrl_value = '0;
    core_seen = 1'b1;
    for (int e = 0; e < EYES; e++) begin
      commits[e] = new();
      irq_rise_ps[e] = 0;
      latch_delay_ps[e] = 0;
      latch_calibrated[e] = 1'b0;
      irq_prev[e] = 1'b0;
      irq_enable[e] = '0;
      irq_enable_ps[e] = 0;
      irq_history[e] = '0;
      counters_cleared[e] = 1'b1;
      pending_commit[e] = 1'b0;
      for (int k = 0; k < COUNTERS; k++) counter_last[e][k] = '0;
    end
  end

  // ==========================================================================
  // Reset and interrupt line monitors
  // ==========================================================================

  always @(posedge clk) begin
    for (int e = 0; e < EYES; e++) begin
      if (!rst_core_n && !core_seen && irq_of(e))
        tb_error($sformatf("irq_eye%0d high during core reset", e));
    end

    if (!rst_core_n && core_seen) begin
      epoch++;
      core_reset_ps = now_ps();
      programmed = 1'b0;
      bus_owner = OWNER_MAIN;
      ctrl_value = '0;
      ctrl_disp_en = 1'b0;
      for (int e = 0; e < EYES; e++) begin
        ctrl_eye_en[e] = 1'b0;
        ctrl_eye_change_ps[e] = now_ps();
        counters_cleared[e] = 1'b1;
        soft_cleared[e] = 1'b0;
        pending_commit[e] = 1'b0;
        restart_counts(e, 1'b1);
        irq_seen[e] = '0;
        irq_enable[e] = '0;
        irq_enable_ps[e] = now_ps();
      end
    end
    core_seen = rst_core_n;

    for (int e = 0; e < EYES; e++) begin
      if (irq_of(e) && !irq_prev[e]) begin
        irq_rise_ps[e] = now_ps();
        irq_rises[e].push_back(now_ps());
      end
      irq_prev[e] = irq_of(e);
      irq_history[e] = {irq_history[e][1:0], irq_of(e)};

      // No status bit can raise a line whose enables are all clear
      if (programmed && rst_core_n && core_seen && irq_enable[e] == 0 &&
          now_ps() - irq_enable_ps[e] > ENABLE_SETTLE_IRQ * P && irq_of(e))
        tb_error($sformatf("irq_eye%0d high while IRQ_ENABLE is zero", e));
    end
  end

  // First rising edge of an interrupt line in a window
  function automatic longint irq_rise_in(int eye, longint after_ps, longint until_ps);
    foreach (irq_rises[eye][i]) begin
      if (irq_rises[eye][i] > after_ps && irq_rises[eye][i] <= until_ps) return irq_rises[eye][i];
    end
    return -1;
  endfunction

  // ==========================================================================
  // APB transfers
  // ==========================================================================

  // The bus is driven with blocking writes 1 ps after the clock edge. The
  // generated model keeps only one of several nonblocking writes made to a
  // signal by one process in one time step, so an idle at the end of one
  // transfer would otherwise hide the setup phase of the next.
  task automatic bus_drive(bit select, bit enable, bit write, bit [15:0] address,
                           bit [31:0] data, bit [3:0] strobe, bit [2:0] prot);
    #1;
    psel = select;
    penable = enable;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = strobe;
    pprot = prot;
  endtask

  task automatic bus_idle();
    bus_drive(1'b0, 1'b0, 1'b0, paddr, pwdata, 4'h0, pprot);
  endtask

  // Debug reads keep off the bus while a timed access waits for its clock,
  // because their long runs of transfers would otherwise delay it.
  bit timed_hold[EYES * 2];

  task automatic bus_acquire(int owner);
    if (owner == OWNER_DEBUG) while (timed_hold.or() != 0) @(posedge clk);
    while (bus_owner != OWNER_NONE && bus_owner != owner) @(posedge clk);
    bus_owner = owner;
  endtask

  task automatic bus_release(int owner);
    if (bus_owner == owner) bus_owner = OWNER_NONE;
  endtask

  // Starts right after a clock edge and returns right after the edge of the
  // access phase; ok is clear when a core reset cut the transfer.
  task automatic apb(input bit write, input bit [15:0] address, input bit [31:0] data,
                     input bit [3:0] strobe, output bit [31:0] rdata, output bit ok);
    int my_epoch = epoch;
    bit unmapped = !addr_mapped(address);
    rdata = '0;
    ok = 1'b0;

    bus_drive(1'b1, 1'b0, write, address, write ? data : rng.next(), write ? strobe : 4'h0,
              3'(rng.next()));
    @(posedge clk);
    if (epoch != my_epoch) begin
      bus_idle();
      return;
    end

    bus_drive(1'b1, 1'b1, pwrite, paddr, pwdata, pstrb, pprot);
    @(posedge clk);
    if (epoch != my_epoch || !rst_core_n) begin
      bus_idle();
      return;
    end

    ok = 1'b1;
    rdata = prdata;
    if (!pready) tb_error($sformatf("APB %h pready low in the access phase", address));
    if (pslverr != unmapped)
      tb_error($sformatf(
               "APB %s %h pslverr %0b, expected %0b",
               write ? "write" : "read",
               address,
               pslverr,
               unmapped
               ));
    if (!write && unmapped && prdata != 0)
      tb_error($sformatf("APB read of unmapped %h returned %h", address, prdata));
    bus_idle();
  endtask

  task automatic reg_write(bit [15:0] address, bit [31:0] data, output bit ok);
    bit [31:0] unused;
    apb(1'b1, address, data, 4'hF, unused, ok);
  endtask

  task automatic reg_read(bit [15:0] address, output bit [31:0] data, output bit ok);
    apb(1'b0, address, 32'h0, 4'h0, data, ok);
  endtask

  task automatic reg_expect(bit [15:0] address, bit [31:0] expected, string what, output bit ok);
    bit [31:0] data;
    reg_read(address, data, ok);
    if (ok && data !== expected)
      tb_error($sformatf("%s: read %h from %h, expected %h", what, data, address, expected));
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Waits so that a transfer started now has its access phase at the first
  // edge at or after the given time
  task automatic wait_access_at(longint time_ps);
    while (now_ps() + 2 * P < time_ps) @(posedge clk);
  endtask

  // ==========================================================================
  // Register access check after reset
  // ==========================================================================

  task automatic register_smoke(output bit ok);
    bit [31:0] data;
    reg_expect(REG_ID, 32'h5041_4C53, "ID reset value", ok);
    if (!ok) return;
    reg_expect(REG_VERSION, 32'h0001_0000, "VERSION reset value", ok);
    reg_expect(REG_CTRL, 32'h0, "CTRL reset value", ok);
    reg_expect(REG_STATUS, 32'h0, "STATUS reset value", ok);
    reg_expect(REG_DISP_HACT, 32'd768, "DISP_HACT reset value", ok);
    reg_expect(REG_DISP_HTOT, 32'd780, "DISP_HTOT reset value", ok);
    reg_expect(REG_DISP_VACT, 32'd3072, "DISP_VACT reset value", ok);
    reg_expect(REG_DISP_VTOT, 32'd3100, "DISP_VTOT reset value", ok);
    reg_expect(REG_LATCH_LEAD, 32'd1560, "LATCH_LEAD reset value", ok);
    for (int e = 0; e < EYES; e++) begin
      bit [15:0] base = eye_base(e);
      reg_expect(base + EYE_COMMIT, 32'h0, "COMMIT reset value", ok);
      reg_expect(base + 16'h010, 32'h0, "EB_BASE_LO reset value", ok);
      reg_expect(base + 16'h02C, 32'h0, "FALLBACK_COLOR reset value", ok);
      reg_expect(base + EYE_POSE_A, 32'h0001_0000, "POSE_A reset value", ok);
      reg_expect(base + EYE_POSE_A + 16'h4, 32'h0, "POSE_B reset value", ok);
      reg_expect(base + EYE_POSE_A + 16'h10, 32'h0001_0000, "POSE_E reset value", ok);
      reg_expect(base + EYE_POSE_A + 16'h20, 32'h0001_0000, "POSE_I reset value", ok);
      reg_expect(base + EYE_POSE_TAG, 32'h0, "POSE_TAG reset value", ok);
      reg_expect(base + EYE_POSE_COMMITTED, 32'h0, "POSE_COMMITTED reset value", ok);
      reg_expect(base + EYE_POSE_LATCHED0, 32'h0, "POSE_LATCHED0 reset value", ok);
      reg_expect(base + EYE_POSE_LATCHED1, 32'h0, "POSE_LATCHED1 reset value", ok);
      reg_expect(base + EYE_IRQ_STATUS, 32'h0, "IRQ_STATUS reset value", ok);
      reg_expect(base + EYE_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset value", ok);
      reg_expect(base + EYE_COUNTER0, 32'h0, "FRAMES reset value", ok);
      reg_expect(base + EYE_DBG_CTRL, 32'h0, "DBG_CTRL reset value", ok);
    end

    // Unmapped addresses, read-only registers and byte strobes
    reg_read(16'h0024, data, ok);
    reg_read(16'h1008, data, ok);
    reg_read(16'h0FFC, data, ok);
    reg_write(16'h1008, 32'hFFFF_FFFF, ok);
    reg_write(16'h3000, 32'hFFFF_FFFF, ok);
    reg_expect(eye_base(0) + EYE_COMMIT, 32'h0, "COMMIT after unmapped write", ok);
    reg_write(REG_ID, 32'h0, ok);
    reg_expect(REG_ID, 32'h5041_4C53, "ID after write", ok);
    apb(1'b1, REG_DISP_HACT, 32'h1234_56AA, 4'b0001, data, ok);
    reg_expect(REG_DISP_HACT, 32'h0000_03AA, "DISP_HACT after byte write", ok);
    reg_write(REG_DISP_HTOT, 32'hFFFF_FFFF, ok);
    reg_expect(REG_DISP_HTOT, 32'h0000_0FFF, "DISP_HTOT reserved bits", ok);
    reg_write(eye_base(1) + 16'h010, 32'hFFFF_FFFF, ok);
    reg_expect(eye_base(1) + 16'h010, 32'hFFFF_FF00, "EB_BASE_LO reserved bits", ok);
    reg_write(eye_base(1) + 16'h010, 32'h0, ok);
    reg_write(eye_base(0) + EYE_POSE_TAG, 32'hABCD_1234, ok);
    reg_expect(eye_base(0) + EYE_POSE_TAG, 32'h0000_1234, "POSE_TAG reserved bits", ok);
  endtask

  // ==========================================================================
  // Programming
  // ==========================================================================

  task automatic write_ctrl(bit [31:0] value, output bit ok);
    reg_write(REG_CTRL, value, ok);
    if (!ok) return;
    ctrl_value   = value;
    ctrl_disp_en = value[0];
    for (int e = 0; e < EYES; e++) begin
      if (ctrl_eye_en[e] != value[1+e]) ctrl_eye_change_ps[e] = now_ps();
      ctrl_eye_en[e] = value[1+e];
    end
  endtask

  task automatic write_shadow(int eye, int frame, output bit ok);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    ok = 1'b1;
    foreach (cfg.shadow_frame[i]) begin
      if (cfg.shadow_frame[i] == frame) begin
        reg_write(eye_base(eye) + 16'(cfg.shadow_reg[i]), cfg.shadow_value[i], ok);
        if (!ok) return;
      end
    end
  endtask

  // With an owner, the bus is taken per write so that timed commits of the
  // other eye are not held off by the staging writes.
  task automatic stage_pose(int eye, pa_tb_pose pose, output bit ok, input int owner = OWNER_NONE);
    bit [15:0] base = eye_base(eye);
    for (int k = 0; k < 10; k++) begin
      if (owner != OWNER_NONE) bus_acquire(owner);
      if (k < 9) reg_write(base + EYE_POSE_A + 16'(4 * k), pose.coeff[k], ok);
      else reg_write(base + EYE_POSE_TAG, 32'(pose.tag), ok);
      if (owner != OWNER_NONE) bus_release(owner);
      if (!ok) return;
    end
  endtask

  task automatic commit_pose(int eye, pa_tb_pose pose, output bit ok);
    reg_write(eye_base(eye) + EYE_POSE_COMMIT, 32'h1, ok);
    if (!ok) return;
    commits[eye].time_ps.push_back(now_ps());
    commits[eye].tag.push_back(pose.tag);
  endtask

  function automatic int pose_index(int eye, int frame, int slice, bit with_lead);
    foreach (tb_case.eye[eye].poses[i]) begin
      pa_tb_pose pose = tb_case.eye[eye].poses[i];
      if (pose.frame == frame && pose.slice == slice && pose.has_lead == with_lead &&
          !pose_done.exists(
              eye * 100000 + i
          ))
        return i;
    end
    return -1;
  endfunction

  task automatic program_block(bit smoke, output bit ok);
    int next_frame = disp_frame + 1;
    bit [31:0] enables = '0;

    if (smoke) begin
      register_smoke(ok);
      if (!ok) return;
    end

    reg_write(REG_DISP_HACT, 32'(tb_case.hact), ok);
    reg_write(REG_DISP_HTOT, 32'(tb_case.htot), ok);
    reg_write(REG_DISP_VACT, 32'(tb_case.vact), ok);
    reg_write(REG_DISP_VTOT, 32'(tb_case.vtot), ok);
    reg_write(REG_LATCH_LEAD, 32'(tb_case.lead), ok);
    if (!ok) return;

    for (int e = 0; e < EYES; e++) begin
      bit [15:0] base = eye_base(e);
      pa_tb_eye_cfg cfg = tb_case.eye[e];
      int index;
      foreach (cfg.reg_offset[i]) begin
        if (cfg.reg_offset[i] != 0) begin
          reg_write(base + 16'(cfg.reg_offset[i]), cfg.reg_value[i], ok);
          if (!ok) return;
        end
      end
      write_shadow(e, next_frame, ok);
      if (!ok) return;
      reg_write(base + EYE_COMMIT, 32'h1, ok);
      reg_write(base + EYE_IRQ_ENABLE, IRQ_ALL, ok);
      if (!ok) return;
      irq_enable[e] = IRQ_ALL;
      irq_enable_ps[e] = now_ps();

      // A core reset leaves the identity pose with tag 0 committed
      commits[e].time_ps.delete();
      commits[e].tag.delete();
      commits[e].time_ps.push_back(now_ps());
      commits[e].tag.push_back(0);
      index = pose_index(e, next_frame, 0, 1'b0);
      if (index >= 0) begin
        pose_done[e*100000+index] = 1'b1;
        stage_pose(e, cfg.poses[index], ok);
        commit_pose(e, cfg.poses[index], ok);
      end
      if (!ok) return;
      enables[1+e] = cfg.en;
    end

    // Eye enables settle ahead of DISP_EN so the first frame is checked too
    write_ctrl(enables, ok);
    if (!ok) return;
    wait_clocks(ENABLE_SETTLE_CLOCKS);
    write_ctrl(enables | 32'h1, ok);
    if (!ok) return;
    programmed = 1'b1;
    tb_note($sformatf("block programmed, CTRL %h, next frame %0d", enables | 32'h1, next_frame));
  endtask

  // ==========================================================================
  // Reset service
  // ==========================================================================

  task automatic core_reset_service();
    int handled = 0;
    bit ok;
    bit [31:0] data;
    forever begin
      @(posedge clk);
      if (epoch != handled) begin
        int my_epoch = epoch;
        handled   = epoch;
        bus_owner = OWNER_MAIN;
        bus_idle();
        for (int e = 0; e < EYES; e++) begin
          foreach (tb_case.eye[e].poses[i]) begin
            if (tb_case.eye[e].poses[i].frame <= disp_frame) pose_done[e*100000+i] = 1'b1;
          end
        end

        // Access phase in the first clock after the reset ends
        while (now_ps() < core_reset_ps + (longint'(core_reset_clocks) - 2) * P) @(posedge clk);
        if (epoch != my_epoch) continue;
        reg_read(REG_CTRL, data, ok);
        if (!ok) tb_error("access in the first clock after core reset was cut by the reset");
        else if (data != 32'h0)
          tb_error($sformatf("CTRL read %h in the first clock after core reset", data));
        else tb_note("first access after core reset reads CTRL reset value");

        program_block(epoch == 1, ok);
        if (ok) bus_release(OWNER_MAIN);
      end
    end
  endtask

  task automatic disp_reset_service();
    bit disp_seen = 1'b1;
    bit ok;
    bit [31:0] data;
    forever begin
      @(posedge clk);
      if (!rst_disp_n && disp_seen && programmed) begin
        bus_acquire(OWNER_MAIN);
        if (now_ps() + P > disp_reset_release_ps) begin
          tb_error("display reset ended before the first-clock access could be placed");
        end else begin
          while (now_ps() + 2 * P <= disp_reset_release_ps) @(posedge clk);
          reg_read(REG_CTRL, data, ok);
          if (ok && data != ctrl_value)
            tb_error(
                $sformatf(
                "CTRL read %h in the first clock after display reset, expected %h", data, ctrl_value
                ));
          else if (ok) tb_note("first access after display reset reads CTRL");
        end
        bus_release(OWNER_MAIN);
      end
      disp_seen = rst_disp_n;
    end
  endtask

  // ==========================================================================
  // Interrupt service
  // ==========================================================================

  // Latched tag must come from the last commit well ahead of the display
  // event, or from a commit between that point and the first sign of the latch
  function automatic void check_latched(int eye, int frame, int slice, int tag, longint bound_ps);
    longint event_ps = latch_time(frame, slice);
    int sure_tag = 0;
    int window[$];
    bit allowed;
    foreach (commits[eye].time_ps[i]) begin
      if (commits[eye].time_ps[i] <= event_ps - LATCH_MARGIN_PS) sure_tag = commits[eye].tag[i];
      else if (commits[eye].time_ps[i] < bound_ps) window.push_back(commits[eye].tag[i]);
    end
    allowed = tag == sure_tag;
    foreach (window[i]) if (window[i] == tag) allowed = 1'b1;
    if (!allowed)
      tb_error($sformatf(
               "eye %0d frame %0d slice %0d latched tag %0d, expected %0d%s",
               eye,
               frame,
               slice,
               tag,
               sure_tag,
               window.size() > 0 ? " or a commit near the latch" : ""
               ));
  endfunction

  // With SLICE_LATCH the only enabled bit, the rise of irq_eye dates the
  // latch cycle to a clock: it lies 2 clocks before the rise, because the
  // status bit is set at the end of the latch cycle and irq_eye is
  // registered from it. The latch must follow the display event of the
  // slice by the crossing alone, which LATCH_MARGIN_PS bounds.
  function automatic void check_latch_time(int eye, int frame, int slice, longint event_ps);
    longint rise;
    longint delay;
    // Before the first start of frame the display position is an estimate
    if (irq_enable[eye] != IRQ_LATCH_ONLY || irq_enable_ps[eye] > event_ps - 64 * P ||
        !disp_anchored)
      return;
    rise = irq_rise_in(eye, event_ps - 16 * P, event_ps + 64 * P);
    if (rise < 0) begin
      tb_error($sformatf(
               "eye %0d frame %0d slice %0d: no SLICE_LATCH interrupt within 64 clocks of the latch event",
               eye,
               frame,
               slice
               ));
      return;
    end
    delay = rise - 2 * P - event_ps;
    $fwrite(checks_fd[eye], "%0d latch slice %0d cycle %0d ps after the display event\n", frame,
            slice, delay);
    // Timed accesses of later slices are placed from the latest latch
    latch_delay_ps[eye] = delay;
    latch_calibrated[eye] = 1'b1;
    if (delay < -DISP_PERIOD_PS - P || delay > LATCH_MARGIN_PS + P)
      tb_error($sformatf(
               "eye %0d frame %0d slice %0d latched %0d ps after its display event, LATCH_LEAD %0d",
               eye,
               frame,
               slice,
               delay,
               tb_case.lead
               ));
  endfunction

  task automatic service_latch(int eye, longint read_ps, output bit ok);
    bit [31:0] entry[2];
    int frame = disp_frame;
    int slice = -1;
    longint bound_ps = read_ps;
    reg_read(eye_base(eye) + EYE_POSE_LATCHED0, entry[0], ok);
    if (!ok) return;
    reg_read(eye_base(eye) + EYE_POSE_LATCHED1, entry[1], ok);
    if (!ok) return;

    for (int s = tb_case.slices() - 1; s >= 0; s--) begin
      longint event_ps = latch_time(frame, s);
      if (event_ps >= 0 && event_ps <= read_ps) begin
        slice = s;
        break;
      end
    end
    if (slice < 0) begin
      tb_note($sformatf("eye %0d slice latch outside the expected window", eye));
      return;
    end
    if (slice_tag.exists(frame_key(eye, frame) * 256 + slice)) return;

    begin
      bit [31:0] value = entry[slice%2];
      longint event_ps = latch_time(frame, slice);
      int tag = int'(value[15:0]);
      if (!value[31] || int'(value[23:16]) != slice) begin
        tb_error($sformatf(
                 "eye %0d frame %0d POSE_LATCHED%0d reads %h, expected slice %0d",
                 eye,
                 frame,
                 slice % 2,
                 value,
                 slice
                 ));
        return;
      end
      if (irq_rise_ps[eye] > event_ps && irq_rise_ps[eye] - P < bound_ps)
        bound_ps = irq_rise_ps[eye] - P;
      check_latch_time(eye, frame, slice, event_ps);

      // Latch cycle estimate for placing commits, from a clean interrupt edge
      if (!latch_calibrated[eye] && irq_rise_ps[eye] > event_ps &&
          irq_rise_ps[eye] < event_ps + 64 * P) begin
        latch_delay_ps[eye]   = irq_rise_ps[eye] - event_ps - 2 * P;
        latch_calibrated[eye] = 1'b1;
      end
      check_latched(eye, frame, slice, tag, bound_ps);
      slice_tag[frame_key(eye, frame)*256+slice] = tag;
      if (slice_count.exists(frame_key(eye, frame))) slice_count[frame_key(eye, frame)]++;
      else slice_count[frame_key(eye, frame)] = 1;
      $fwrite(slices_fd[eye], "%0d %0d %0d\n", frame, slice, tag);
    end
  endtask

  // Bits read from IRQ_STATUS and cleared: latches, underflows, frame starts
  task automatic take_status(int eye, bit [31:0] status, longint read_ps, output bit ok);
    ok = 1'b1;
    irq_seen[eye] |= status[7:0];
    if (status[IRQ_SLICE_LATCH]) service_latch(eye, read_ps, ok);
    if (ok && status[IRQ_UNDERFLOW]) begin
      int frame = active_line() < 0 ? disp_frame - 1 : disp_frame;
      underflow_irqs[frame_key(eye, frame)]++;
      tb_note($sformatf("eye %0d UNDERFLOW interrupt in frame %0d", eye, frame));
    end
    if (ok && status[IRQ_FRAME_START] && irq_rise_ps[eye] >= frame_start_time(disp_frame))
      frame_irq_ps[frame_key(eye, disp_frame)] = irq_rise_ps[eye];
    if (ok && (status & 32'h3E) != 0) tb_note($sformatf("eye %0d IRQ_STATUS %h", eye, status));
  endtask

  // With every bit enabled the service runs on the interrupt. Otherwise it
  // polls, and then clears a random part of the bits first and reads again:
  // a W1C write may clear only the bits written.
  task automatic isr(int eye);
    bit ok;
    bit [31:0] status;
    bit [31:0] again;
    bit [31:0] part;
    logic irq_before;
    logic irq_after;
    logic [2:0] irq_around;
    longint read_ps;
    bit expected;
    int idle = 0;
    forever begin
      @(posedge clk);
      if (!programmed || !rst_core_n) continue;
      idle++;
      if (!irq_of(eye) && (irq_enable[eye] == IRQ_ALL || idle < POLL_CLOCKS)) continue;
      idle = 0;
      bus_acquire(OWNER_ISR + eye);

      reg_read(eye_base(eye) + EYE_IRQ_STATUS, status, ok);
      read_ps = now_ps();
      irq_before = irq_of(eye);
      irq_around = irq_history[eye];
      @(posedge clk);
      irq_after = irq_of(eye);
      if (!ok) begin
        bus_release(OWNER_ISR + eye);
        continue;
      end

      // irq_eye follows status and enable through one register. An event
      // can land between the clock whose status the read returns and the
      // samples of irq_eye, and an event only sets bits, so a poll also
      // accepts the samples of the clocks before the access phase.
      expected = (status & irq_enable[eye]) != 0;
      if (irq_enable[eye] != IRQ_ALL && irq_around[1:0] != {2{!expected}}) irq_before = expected;
      if (now_ps() - irq_enable_ps[eye] > ENABLE_SETTLE_IRQ * P && irq_before != expected &&
          irq_after != expected)
        tb_error($sformatf(
                 "irq_eye%0d is %0b while IRQ_STATUS reads %h and IRQ_ENABLE %h",
                 eye,
                 irq_after,
                 status,
                 irq_enable[eye]
                 ));
      if ((status & ~IRQ_ALL) != 0) tb_error($sformatf("IRQ_STATUS reserved bits set: %h", status));

      part = status & rng.next();
      if (irq_enable[eye] != IRQ_ALL && part != 0 && part != status) begin
        reg_write(eye_base(eye) + EYE_IRQ_STATUS, part, ok);
        if (ok) reg_read(eye_base(eye) + EYE_IRQ_STATUS, again, ok);
        if (ok && (status & ~part & ~again) != 0)
          tb_error($sformatf(
                   "eye %0d W1C of %h cleared other bits: IRQ_STATUS %h, then %h",
                   eye,
                   part,
                   status,
                   again
                   ));
        if (ok && again != 0) reg_write(eye_base(eye) + EYE_IRQ_STATUS, again, ok);
        status |= again;
      end else if (status != 0) begin
        reg_write(eye_base(eye) + EYE_IRQ_STATUS, status, ok);
      end

      if (ok) take_status(eye, status, read_ps, ok);
      bus_release(OWNER_ISR + eye);
    end
  endtask

  // ==========================================================================
  // Interrupt enables and the W1C probe
  // ==========================================================================

  task automatic enable_service(int eye);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    bit ok;
    bit [31:0] data;
    foreach (cfg.irq_enables[i]) begin
      pa_tb_irq_event item = cfg.irq_enables[i];
      do
      @(posedge clk);
      while (!(programmed && disp_running && disp_frame == item.frame &&
               active_line() >= item.line));
      bus_acquire(OWNER_ENABLE + eye);
      reg_write(eye_base(eye) + EYE_IRQ_ENABLE, item.value, ok);
      if (ok) begin
        irq_enable[eye] = item.value & IRQ_ALL;
        irq_enable_ps[eye] = now_ps();
        reg_expect(eye_base(eye) + EYE_IRQ_ENABLE, item.value & IRQ_ALL, "IRQ_ENABLE", ok);
      end
      bus_release(OWNER_ENABLE + eye);
      tb_note($sformatf(
              "eye %0d IRQ_ENABLE %h in frame %0d line %0d",
              eye,
              item.value & IRQ_ALL,
              disp_frame,
              active_line()
              ));
    end
  endtask

  // A probe clears SLICE_LATCH near the latch cycle of its slice and reads
  // the bit back. Commits placed near the latch are recorded the same way,
  // and both are dated against the rise of irq_eye for their slice.
  class pa_tb_sample;
    int frame;
    int slice;
    longint time_ps;
    int tag;
    bit result;
  endclass

  pa_tb_sample probe_samples[EYES][$];
  pa_tb_sample commit_samples[EYES][$];

  localparam int PROBE_READ_CLOCKS = 24;
  localparam int NEAR_LATCH_CLOCKS = 8;

  task automatic probe_service(int eye);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    bit ok;
    bit [31:0] status;
    foreach (cfg.probes[i]) begin
      pa_tb_probe item = cfg.probes[i];
      longint target;
      pa_tb_sample sample = new();
      do begin
        @(posedge clk);
        target = latch_time(item.frame, item.slice);
        if (target >= 0) target += latch_delay_ps[eye] - longint'(item.lead) * P;
        if (programmed && target >= 0 && now_ps() >= target - HOLD_CLOCKS * P)
          timed_hold[EYES+eye] = 1'b1;
      end while (!(programmed && disp_running && target >= 0 &&
                   now_ps() >= target - GRAB_CLOCKS * P));
      if (now_ps() > target - 2 * P) begin
        tb_error($sformatf("eye %0d W1C probe of frame %0d slice %0d could not be placed", eye,
                           item.frame, item.slice));
        timed_hold[EYES+eye] = 1'b0;
        continue;
      end
      bus_acquire(OWNER_PROBE + eye);
      wait_access_at(target);
      reg_write(eye_base(eye) + EYE_IRQ_STATUS, IRQ_LATCH_ONLY, ok);
      sample.time_ps = now_ps();
      timed_hold[EYES+eye] = 1'b0;
      wait_clocks(PROBE_READ_CLOCKS);
      if (ok) reg_read(eye_base(eye) + EYE_IRQ_STATUS, status, ok);
      if (ok && status != 0) reg_write(eye_base(eye) + EYE_IRQ_STATUS, status, ok);
      if (ok) begin
        sample.frame  = item.frame;
        sample.slice  = item.slice;
        sample.result = status[IRQ_SLICE_LATCH];
        probe_samples[eye].push_back(sample);
        take_status(eye, status | IRQ_LATCH_ONLY, now_ps(), ok);
      end
      bus_release(OWNER_PROBE + eye);
    end
  endtask

  // Last clock offset from the irq_eye rise that gives each outcome, as an
  // interval [low, high] of the boundary; high < low when the samples
  // contradict each other.
  function automatic void boundary(pa_tb_sample samples[$], int eye, string what,
                                   output int low, output int high, output int used);
    low  = -1000;
    high = 1000;
    used = 0;
    foreach (samples[i]) begin
      longint event_ps = latch_time(samples[i].frame, samples[i].slice);
      longint rise = irq_rise_in(eye, event_ps - 16 * P, event_ps + 64 * P);
      longint span;
      int offset;
      if (event_ps < 0 || rise < 0) continue;
      // The access time lies 1 ps after its edge, so round down, not to zero
      span = samples[i].time_ps - rise;
      offset = int'(span >= 0 ? span / P : -((P - 1 - span) / P));
      if (offset < -NEAR_LATCH_CLOCKS || offset > NEAR_LATCH_CLOCKS) continue;
      used++;
      $fwrite(checks_fd[eye], "%0d %s slice %0d at %0d clocks from the irq rise: %0d\n",
              samples[i].frame, what, samples[i].slice, offset, samples[i].result);
      if (samples[i].result && offset > low) low = offset;
      if (!samples[i].result && offset - 1 < high) high = offset - 1;
    end
  endfunction

  // A W1C in the latch cycle leaves SLICE_LATCH set, and a commit in the
  // latch cycle belongs to the next slice, so the last probe clock that
  // keeps the bit is one after the last commit clock that is latched.
  function automatic void probe_analysis();
    for (int e = 0; e < EYES; e++) begin
      int w_low, w_high, w_used, c_low, c_high, c_used;
      pa_tb_sample commits_near[$];
      if (probe_samples[e].size() == 0 && tb_case.eye[e].probes.size() == 0) continue;
      foreach (commit_samples[e][i]) begin
        int key = frame_key(e, commit_samples[e][i].frame) * 256 + commit_samples[e][i].slice;
        if (!slice_tag.exists(key)) continue;
        commit_samples[e][i].result = slice_tag[key] == commit_samples[e][i].tag;
        commits_near.push_back(commit_samples[e][i]);
      end
      boundary(probe_samples[e], e, "w1c probe", w_low, w_high, w_used);
      boundary(commits_near, e, "pose commit latched", c_low, c_high, c_used);
      tb_note($sformatf(
              "eye %0d last W1C clock keeping SLICE_LATCH %0d to %0d (%0d probes), last commit clock latched %0d to %0d (%0d commits), from the irq rise",
              e,
              w_low,
              w_high,
              w_used,
              c_low,
              c_high,
              c_used
              ));
      // The samples bound both boundaries to intervals. They must allow the
      // rule and rule out a W1C that wins over the event of its clock.
      if (w_high < w_low)
        tb_error($sformatf("eye %0d W1C probes of SLICE_LATCH are not monotonic in time", e));
      else if (c_high < c_low)
        tb_error($sformatf("eye %0d commits near the latch are not monotonic in time", e));
      else if ((w_low > c_low + 1 ? w_low : c_low + 1) > (w_high < c_high + 1 ? w_high : c_high + 1))
        tb_error($sformatf(
                 "eye %0d last W1C clock keeping SLICE_LATCH (%0d to %0d) is not one after the last latched commit clock (%0d to %0d): a W1C in the latch cycle must leave the bit set",
                 e,
                 w_low,
                 w_high,
                 c_low,
                 c_high
                 ));
      else if ((w_low > c_low ? w_low : c_low) <= (w_high < c_high ? w_high : c_high))
        tb_error($sformatf(
                 "eye %0d W1C probe undecided: W1C boundary %0d to %0d, commit boundary %0d to %0d",
                 e,
                 w_low,
                 w_high,
                 c_low,
                 c_high
                 ));
      else
        tb_note($sformatf("eye %0d a W1C in the latch cycle leaves SLICE_LATCH set", e));
    end
  endfunction

  // ==========================================================================
  // Pose writer
  // ==========================================================================

  // Commit time of a pose, or -1 while the frame timing is unknown
  function automatic longint pose_target(int eye, pa_tb_pose pose, longint earliest);
    longint latch_ps = latch_time(pose.frame, pose.slice);
    longint previous_ps;
    longint line_ps = longint'(tb_case.htot) * DISP_PERIOD_PS;
    longint span;
    if (latch_ps < 0) return -1;
    if (pose.has_lead) return latch_ps + latch_delay_ps[eye] - longint'(pose.lead) * P;
    previous_ps = pose.slice > 0 ? latch_time(pose.frame, pose.slice - 1) :
        latch_time(pose.frame - 1, tb_case.slices() - 1);
    if (previous_ps < 0 || previous_ps < earliest) previous_ps = earliest;
    span = latch_ps - 4 * line_ps - previous_ps;
    if (span <= 0) return previous_ps;
    return previous_ps + span / 4 + rng.range(0, span / 2);
  endfunction

  task automatic pose_writer(int eye);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    bit ok;
    longint earliest = 0;
    forever begin
      int index = -1;
      int my_epoch;
      longint target = -1;
      bit staged = 1'b0;

      @(posedge clk);
      if (!programmed) continue;
      foreach (cfg.poses[i]) begin
        if (!pose_done.exists(eye * 100000 + i)) begin
          index = i;
          break;
        end
      end
      if (index < 0) continue;
      my_epoch = epoch;
      timed_hold[eye] = 1'b0;

      while (epoch == my_epoch && !pose_done.exists(
          eye * 100000 + index
      )) begin
        if (target < 0 || cfg.poses[index].has_lead)
          target = pose_target(eye, cfg.poses[index], earliest);
        if (target >= 0 && cfg.poses[index].has_lead && now_ps() >= target - HOLD_CLOCKS * P)
          timed_hold[eye] = 1'b1;
        if (target >= 0 && !staged && now_ps() >= target - STAGE_CLOCKS * P) begin
          stage_pose(eye, cfg.poses[index], ok, OWNER_POSE + eye);
          staged = ok;
        end
        if (staged && now_ps() >= target - GRAB_CLOCKS * P) begin
          longint latch_ps = latch_time(cfg.poses[index].frame, cfg.poses[index].slice);
          bus_acquire(OWNER_POSE + eye);
          wait_access_at(target);
          commit_pose(eye, cfg.poses[index], ok);
          bus_release(OWNER_POSE + eye);
          timed_hold[eye] = 1'b0;
          if (ok) begin
            pose_done[eye*100000+index] = 1'b1;
            earliest = now_ps() + P;
            if (cfg.poses[index].has_lead && cfg.probes.size() > 0) begin
              pa_tb_sample sample = new();
              sample.frame   = cfg.poses[index].frame;
              sample.slice   = cfg.poses[index].slice;
              sample.time_ps = now_ps();
              sample.tag     = cfg.poses[index].tag;
              commit_samples[eye].push_back(sample);
            end
            $fwrite(commits_fd[eye], "pose %0d %0d tag %0d lead %0d\n", cfg.poses[index].frame,
                    cfg.poses[index].slice, cfg.poses[index].tag,
                    (latch_ps + latch_delay_ps[eye] - now_ps()) / P);
          end
        end
        @(posedge clk);
      end
    end
  endtask

  // ==========================================================================
  // Eye enable toggles
  // ==========================================================================

  task automatic toggle_service(int eye);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    bit ok;
    foreach (cfg.toggles[i]) begin
      pa_tb_event item = cfg.toggles[i];
      do
      @(posedge clk);
      while (
          !(programmed && disp_running && disp_frame == item.frame && active_line() >= item.line));
      bus_acquire(OWNER_TOGGLE + eye);
      write_ctrl(ctrl_value & ~(32'h2 << eye), ok);
      bus_release(OWNER_TOGGLE + eye);
      tb_note($sformatf("eye %0d disabled at frame %0d line %0d", eye, disp_frame, active_line()));
      wait_clocks(int'(item.length));
      bus_acquire(OWNER_TOGGLE + eye);
      write_ctrl(ctrl_value | (32'h2 << eye), ok);
      bus_release(OWNER_TOGGLE + eye);
      tb_note($sformatf("eye %0d enabled again", eye));
    end
  endtask

  // ==========================================================================
  // Display restarts and STATUS
  // ==========================================================================

  // STATUS follows DISP_EN through two synchronizers, which this bound covers
  // with a wide margin.
  localparam int STATUS_SETTLE_CLOCKS = 64;
  localparam bit [31:0] STATUS_RUNNING = 32'h1;

  // An eye is in a frame in mid-frame when it was enabled well before the
  // frame started and the frame was not cut short before this point
  task automatic status_check(string when, output bit ok);
    bit [31:0] data;
    bit [31:0] expected = STATUS_RUNNING;
    bit [31:0] known = STATUS_RUNNING;
    longint start_ps = frame_start_time(disp_frame);
    reg_read(REG_STATUS, data, ok);
    if (!ok) return;
    for (int e = 0; e < EYES; e++) begin
      if (start_ps >= 0 && ctrl_eye_change_ps[e] < start_ps - 64 * P) begin
        known[1+e] = 1'b1;
        expected[1+e] = ctrl_eye_en[e];
      end
    end
    if ((data & known) != expected || (data & ~32'h7) != 0)
      tb_error($sformatf(
               "STATUS reads %h %s, expected %h in the bits %h", data, when, expected, known));
    else tb_note($sformatf("STATUS reads %h %s", data, when));
  endtask

  task automatic status_wait(bit running, string when, output bit ok);
    bit [31:0] data;
    longint start_ps = now_ps();
    do begin
      reg_read(REG_STATUS, data, ok);
      if (!ok) return;
    end while (data[0] != running && now_ps() < start_ps + STATUS_SETTLE_CLOCKS * P);
    if (data[0] != running)
      tb_error($sformatf(
               "STATUS reads %h %0d clocks %s, expected display running %0b",
               data,
               STATUS_SETTLE_CLOCKS,
               when,
               running
               ));
  endtask

  // DISP_EN is cleared at a point of a frame and set again a number of core
  // clocks later. The cut frame is not streamed whole, and the restart
  // begins a new frame at line 0.
  task automatic restart_service();
    bit ok;
    foreach (tb_case.restarts[i]) begin
      pa_tb_event item = tb_case.restarts[i];
      longint stop_ps;
      do
      @(posedge clk);
      while (!(programmed && disp_running && disp_anchored && disp_frame == item.frame &&
               active_line() >= item.line));

      bus_acquire(OWNER_RESTART);
      status_check($sformatf("in frame %0d line %0d", disp_frame, active_line()), ok);
      restart_frame[disp_frame] = 1'b1;
      write_ctrl(ctrl_value & ~32'h1, ok);
      stop_ps = now_ps();
      tb_note($sformatf("DISP_EN cleared in frame %0d line %0d", disp_frame, active_line()));
      if (ok) status_wait(1'b0, "after DISP_EN was cleared", ok);
      bus_release(OWNER_RESTART);

      while (now_ps() < stop_ps + item.length * P) @(posedge clk);
      bus_acquire(OWNER_RESTART);
      write_ctrl(ctrl_value | 32'h1, ok);
      tb_note($sformatf("DISP_EN set again after %0d clocks", (now_ps() - stop_ps) / P));
      if (ok) status_wait(1'b1, "after DISP_EN was set again", ok);
      bus_release(OWNER_RESTART);
    end
  endtask

  // DISP_EN is cleared and set again at display clocks from the start of
  // each frame of a run. Every restart opens the next frame, so a run cuts
  // consecutive frames. The bus is held from the clear to the set so that
  // both accesses land on their clocks.
  localparam int RESTART_GRAB_CLOCKS = 32;

  task automatic restart_at_service();
    bit ok;
    foreach (tb_case.rounds[i]) begin
      pa_tb_round item = tb_case.rounds[i];
      for (int frame = item.first; frame <= item.last; frame++) begin
        longint start_ps;
        longint clear_ps;
        longint set_ps;
        int clear_clocks;
        int set_clocks;
        do
        @(posedge clk);
        while (!(programmed && disp_running && disp_frame >= frame));
        if (disp_frame != frame) begin
          tb_error($sformatf("restart in frame %0d missed, the display is in frame %0d", frame,
                             disp_frame));
          continue;
        end

        start_ps = frame_start_time(frame);
        clear_clocks = int'(rng.range(longint'(item.clear_low), longint'(item.clear_high)));
        set_clocks = int'(rng.range(longint'(item.set_low), longint'(item.set_high)));
        clear_ps = start_ps + longint'(clear_clocks) * DISP_PERIOD_PS;
        set_ps = start_ps + longint'(set_clocks) * DISP_PERIOD_PS;
        while (now_ps() < clear_ps - RESTART_GRAB_CLOCKS * P) @(posedge clk);
        bus_acquire(OWNER_RESTART);
        if (now_ps() > clear_ps - 2 * P) begin
          tb_error($sformatf("DISP_EN clear in frame %0d could not be placed", frame));
          bus_release(OWNER_RESTART);
          continue;
        end
        wait_access_at(clear_ps);
        restart_frame[frame] = 1'b1;
        write_ctrl(ctrl_value & ~32'h1, ok);
        if (ok) begin
          wait_access_at(set_ps);
          write_ctrl(ctrl_value | 32'h1, ok);
        end
        bus_release(OWNER_RESTART);
        tb_note($sformatf(
                "frame %0d: DISP_EN cleared %0d and set %0d display clocks after its start",
                frame,
                clear_clocks,
                set_clocks
                ));
      end
    end
  endtask

  // ==========================================================================
  // Frame service: shadow commits, counters and expectations
  // ==========================================================================

  // Counters are read in this order so that a counter bounded by others is
  // read before them, and the bound holds although the reads are spread over
  // many clocks. The cache counters come first, ahead of the next frame's
  // prefetch.
  function automatic int counter_at(int position);
    localparam int FIRST = 6;
    int first[FIRST] = '{23, 24, 16, 15, 14, 20};
    int rest = position - FIRST;
    if (position < FIRST) return first[position];
    for (int k = 0; k < ALL_COUNTERS; k++) begin
      bit listed = 1'b0;
      foreach (first[j]) if (first[j] == k) listed = 1'b1;
      if (listed) continue;
      if (rest == 0) return k;
      rest--;
    end
    return -1;
  endfunction

  task automatic read_counters(int frame, output bit ok);
    bit [31:0] value;
    longint absolute[ALL_COUNTERS];
    for (int e = 0; e < EYES; e++) begin
      for (int position = 0; position < COUNTERS; position++) begin
        int k = counter_at(position);
        reg_read(eye_base(e) + EYE_COUNTER0 + 16'(4 * k), value, ok);
        if (!ok) return;
        absolute[k] = longint'(value);
        if (counters_cleared[e]) counter_delta[frame_key(e, frame)*32+k] = longint'(value);
        else counter_delta[frame_key(e, frame)*32+k] = longint'(32'(value - counter_last[e][k]));
        counter_last[e][k] = value;
      end
      for (int k = 0; k < COUNTERS; k++)
        $fwrite(counters_fd[e], "%0d %s %0d\n", frame, counter_name(k), counter_delta[frame_key(
                e, frame)*32+k]);
      counters_cleared[e] = 1'b0;
      check_prefetch_relations(e, frame, absolute, "at the frame start");
    end
  endtask

  function automatic longint delta_of(int eye, int frame, int index);
    if (!counter_delta.exists(frame_key(eye, frame) * 32 + index)) return -1;
    return counter_delta[frame_key(eye, frame)*32+index];
  endfunction

  function automatic void check_frame(int eye, int frame);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    int key = frame_key(eye, frame);
    string kind;
    int state = stream_state.exists(key) ? stream_state[key] : 0;
    int irqs = underflow_irqs.exists(key) ? underflow_irqs[key] : 0;
    longint underflows = delta_of(eye, frame, CNT_UNDERFLOWS);
    longint pixels = delta_of(eye, frame, CNT_UNDERFLOW_PIXELS);
    longint aborts = delta_of(eye, frame, CNT_ABORTS);
    string name = $sformatf("eye %0d frame %0d", eye, frame);

    if (!cfg.expect_kind.exists(frame)) return;
    kind = cfg.expect_kind[frame];
    case (kind)
      "exact", "accuracy", "stream": begin
        if (state != 2)
          tb_error($sformatf("%s expected %s but was not streamed whole", name, kind));
        if (underflows != 0 || irqs != 0)
          tb_error($sformatf(
                   "%s expected %s but underflowed (counter %0d, interrupts %0d)",
                   name,
                   kind,
                   underflows,
                   irqs
                   ));
        if (!slice_count.exists(key) || slice_count[key] != tb_case.slices())
          tb_error($sformatf(
                   "%s has %0d slice latches, expected %0d",
                   name,
                   slice_count.exists(
                       key
                   ) ? slice_count[key] : 0,
                   tb_case.slices()
                   ));
      end
      "underflow": begin
        if (state != 2)
          tb_error($sformatf("%s expected underflow but was not streamed whole", name));
        if (underflows < 1) tb_error($sformatf("%s underflow not counted in UNDERFLOWS", name));
        if (pixels <= 0 || pixels % 4 != 0 || pixels > 4 * tb_case.hact * tb_case.vact)
          tb_error($sformatf("%s UNDERFLOW_PIXELS grew by %0d", name, pixels));
        if (aborts < 1) tb_error($sformatf("%s underflow not counted in ABORTS", name));
        if (irqs < 1) tb_error($sformatf("%s UNDERFLOW interrupt not seen", name));
      end
      "exact_or_underflow": begin
        if (state != 2) tb_error($sformatf("%s was not streamed whole", name));
        if (underflows == 0 && irqs == 0) begin
          if (!slice_count.exists(key) || slice_count[key] != tb_case.slices())
            tb_error($sformatf(
                     "%s has %0d slice latches, expected %0d",
                     name,
                     slice_count.exists(
                         key
                     ) ? slice_count[key] : 0,
                     tb_case.slices()
                     ));
        end else begin
          tb_note($sformatf("%s underflowed, which its expectation allows", name));
          if (underflows < 1 || irqs < 1 || aborts < 1)
            tb_error($sformatf(
                     "%s underflow reported as UNDERFLOWS %0d, ABORTS %0d, interrupts %0d",
                     name,
                     underflows,
                     aborts,
                     irqs
                     ));
          if (pixels <= 0 || pixels % 4 != 0 || pixels > 4 * tb_case.hact * tb_case.vact)
            tb_error($sformatf("%s UNDERFLOW_PIXELS grew by %0d", name, pixels));
        end
      end
      "aborted": begin
        if (reset_frame.exists(frame) && reset_frame[frame] == 1 && cfg.en && irqs < 1)
          tb_error($sformatf("%s display reset did not raise UNDERFLOW", name));
      end
      default: tb_error($sformatf("%s unknown expectation %s", name, kind));
    endcase
  endfunction

  // Swap cycle estimate from the latest FRAME_START interrupt: status is set
  // at the end of the swap cycle and irq_eye is registered from it.
  function automatic longint swap_time(int eye, int frame);
    longint start_ps = frame_start_time(frame);
    if (start_ps < 0) return -1;
    for (int f = frame - 1; f >= 0; f--) begin
      int key = frame_key(eye, f);
      if (frame_irq_ps.exists(key) && frame_start_time(f) >= 0)
        return start_ps + frame_irq_ps[key] - frame_start_time(f) - 2 * P;
    end
    return start_ps + 8 * P;
  endfunction

  task automatic shadow_writer(int eye);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    bit ok;
    for (int frame = 1; frame < tb_case.frames; frame++) begin
      int lead;
      longint target;
      int my_epoch;
      if (!cfg.has_shadow(frame)) continue;
      lead = cfg.swap_lead.exists(frame) ? cfg.swap_lead[frame] : 1000;

      do begin
        @(posedge clk);
        target = swap_time(eye, frame);
      end while (!(programmed && disp_running && disp_frame >= 0 && target > 0 &&
                   now_ps() >= target - (longint'(lead) + STAGE_CLOCKS) * P));
      if (disp_frame >= frame && lead > 0) begin
        tb_note($sformatf(
                "eye %0d shadow commit for frame %0d skipped, frame already started", eye, frame));
        continue;
      end
      my_epoch = epoch;
      target   = swap_time(eye, frame) - longint'(lead) * P;

      bus_acquire(OWNER_SHADOW + eye);
      write_shadow(eye, frame, ok);
      if (ok) begin
        wait_access_at(target);
        reg_write(eye_base(eye) + EYE_COMMIT, 32'h1, ok);
      end
      bus_release(OWNER_SHADOW + eye);
      if (!ok || epoch != my_epoch) continue;

      begin
        int placed = int'((swap_time(eye, frame) - now_ps()) / P);
        shadow_commit_ps[frame_key(eye, frame)] = now_ps();
        $fwrite(commits_fd[eye], "shadow %0d lead %0d placed %0d\n", frame, lead, placed);
        if ((lead > 2 && placed < 2) || (lead < -2 && placed > -2))
          tb_error($sformatf(
                   "eye %0d COMMIT for frame %0d placed %0d clocks before the swap, asked %0d",
                   eye,
                   frame,
                   placed,
                   lead
                   ));
      end
    end
  endtask

  // COMMIT reads back clear once its set has been copied
  task automatic commit_check(int frame, output bit ok);
    bit [31:0] data;
    ok = 1'b1;
    for (int e = 0; e < EYES; e++) begin
      int key = frame_key(e, frame);
      bit placed = shadow_commit_ps.exists(key);
      longint start_ps = frame_start_time(frame);
      if (!placed && !pending_commit[e]) continue;
      reg_read(eye_base(e) + EYE_COMMIT, data, ok);
      if (!ok) return;
      if (!placed) begin
        if (data[0])
          tb_error($sformatf("eye %0d COMMIT still set after the frame %0d swap", e, frame));
        pending_commit[e] = 1'b0;
        continue;
      end
      if (data[0] && shadow_commit_ps[key] <= start_ps - LATCH_MARGIN_PS)
        tb_error($sformatf(
                 "eye %0d COMMIT written before frame %0d started is still pending", e, frame));
      if (!data[0] && frame_irq_ps.exists(key) && shadow_commit_ps[key] >= frame_irq_ps[key] - P)
        tb_error($sformatf(
                 "eye %0d COMMIT written after the frame %0d swap was consumed by it", e, frame));
      pending_commit[e] = data[0];
      tb_note($sformatf(
              "eye %0d COMMIT of frame %0d %0d clocks before FRAME_START rise, %s",
              e,
              frame,
              frame_irq_ps.exists(
                  key
              ) ? (frame_irq_ps[key] - shadow_commit_ps[key]) / P : 0,
              data[0] ? "pending to the next frame" : "applied"
              ));
    end
  endtask

  task automatic frame_service();
    int pending = 0;
    int counted = -1;
    bit ok;
    forever begin
      @(posedge clk);
      if (!programmed || !disp_running) continue;

      if (disp_frame > pending && counted < pending) begin
        bus_acquire(OWNER_FRAME);
        read_counters(pending, ok);
        bus_release(OWNER_FRAME);
        if (ok) counted = pending;
        continue;
      end

      if (disp_frame > pending && disp_line >= 2) begin
        int frame = disp_frame;
        bus_acquire(OWNER_FRAME);
        commit_check(frame, ok);
        bus_release(OWNER_FRAME);
        if (!ok) continue;
        for (int f = pending; f < frame; f++) begin
          for (int e = 0; e < EYES; e++) check_frame(e, f);
        end
        pending = frame;
        if (pending >= tb_case.frames) begin
          while (checks_on && blank_checked < tb_case.frames) @(posedge clk);
          probe_analysis();
          sweep_analysis();
          test_done = 1'b1;
        end
      end
    end
  endtask

  // ==========================================================================
  // Counter, interrupt and debug checks
  // ==========================================================================

  // Counters are compared at a point where both memories have been idle for
  // QUIET_CLOCKS, so no event can be in flight between a port and a counter.
  localparam int QUIET_CLOCKS = 96;
  localparam int DEBUG_TIMEOUT_CLOCKS = 40_000;
  localparam int DEBUG_POLL_CLOCKS = 4;
  localparam int SLOTS = DIR_SLOTS;
  localparam int HDR_LINES = HDR_CACHE_LINES;
  localparam int STORE_SLOTS = 4;
  localparam int SLOT_TRIES = 48;
  localparam longint MESH_ROW_BYTES = 780;

  localparam bit [15:0] EYE_DBG_ADDR_LO = 16'h504;
  localparam bit [15:0] EYE_DBG_ADDR_HI = 16'h508;
  localparam bit [15:0] EYE_DBG_DATA0 = 16'h520;

  localparam int DBG_MEMORY = 0;
  localparam int DBG_TILE_STORE = 1;
  localparam int DBG_DIRECTORY = 2;
  localparam int DBG_HDR_CACHE = 3;

  localparam int SLOT_INVALID = 0;
  localparam int SLOT_PENDING = 1;
  localparam int SLOT_VALID = 2;
  localparam int SLOT_ERROR = 3;

  localparam int CNT_MESH_ERRORS = 6;
  localparam int CNT_LAYER_ERRORS = 7;
  localparam int CNT_POSE_OVERRUNS = 8;
  localparam int CNT_MESH_BEATS = 12;
  localparam int CNT_LAYER_BEATS = 13;
  localparam int CNT_LOOKUPS = 14;
  localparam int CNT_MISSES = 15;
  localparam int CNT_PREFETCH_FILLS = 16;
  localparam int CNT_LOOKUP_STALLS = 17;
  localparam int CNT_TICKET_WAITS = 18;
  localparam int CNT_QUADS_OUT = 19;
  localparam int CNT_PF_LOOKUPS = 20;
  localparam int CNT_PF_DUPLICATES = 21;
  localparam int CNT_PF_LATE = 22;
  localparam int CNT_PF_RETRIES = 23;
  localparam int CNT_PF_RETRY_LOST = 24;

  // A retry may reach PF_RETRIES one clock before PF_LOOKUPS, two halves a
  // clock. After CNT_CLEAR the retry buffers (4 entries per half) and the
  // lookups then in the pipeline can still count against a zeroed
  // PF_LOOKUPS.
  localparam int RETRY_SKEW = 2;
  localparam int CLEAR_CARRY = 16;

  bit checks_on;
  bit clear_test;
  bit soft_cleared[EYES];
  longint clear_ps[EYES];
  longint base_reads[EYES][CLIENTS];
  longint base_beats[EYES][CLIENTS];
  longint base_failed[EYES][CLIENTS];
  int base_mesh_failed[EYES];
  int base_layer_failed[EYES];
  longint seen_failed[EYES][CLIENTS];
  bit [7:0] irq_seen[EYES];
  int checks_fd[EYES];
  longint quads_carry_low[EYES];
  longint quads_carry_high[EYES];
  int blank_checked;
  bit stream_error_known[EYES];
  bit stream_error_seen[EYES];
  int tile_texel[64][3];
  int header_frame[EYES];
  int header_epoch[EYES];
  longint header_beats_base[EYES];
  longint header_failed_base[EYES];
  longint header_flight_base[EYES];
  bit header_frozen[EYES];
  bit header_frozen_ok[EYES];
  bit header_complete_ok[int];

  function automatic string case_name();
    string name = case_dir;
    for (int i = name.len() - 1; i >= 0; i--) begin
      if (name[i] == "/") return name.substr(i + 1, name.len() - 1);
    end
    return name;
  endfunction

  function automatic bit name_starts(string name, string prefix);
    return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic void restart_counts(int eye, bit from_zero);
    for (int client = 0; client < CLIENTS; client++) begin
      base_reads[eye][client] = from_zero ? 0 : pa_tb_mem_pkg::mem_reads[eye][client];
      seen_failed[eye][client] = from_zero ? 0 : pa_tb_mem_pkg::mem_failed_reads[eye][client];
      base_beats[eye][client] = from_zero ? 0 : pa_tb_mem_pkg::mem_beats[eye][client];
      base_failed[eye][client] = from_zero ? 0 : pa_tb_mem_pkg::mem_failed_reads[eye][client];
    end
    base_mesh_failed[eye] = from_zero ? 0 : pa_tb_mem_pkg::mem_failed_mesh[eye].size();
    base_layer_failed[eye] = from_zero ? 0 : pa_tb_mem_pkg::mem_failed_layer[eye].size();
    clear_ps[eye] = now_ps();
    quads_carry_low[eye] = 0;
    quads_carry_high[eye] = 0;
  endfunction

  function automatic bit [31:0] eye_reg(int eye, int offset);
    return tb_case.eye[eye].reg_get(offset, 32'h0);
  endfunction

  localparam int PREFETCH_OFFSET = 'h004;
  localparam int PREFETCH_COUNTERS[6] = '{
      CNT_PREFETCH_FILLS, CNT_PF_LOOKUPS, CNT_PF_DUPLICATES, CNT_PF_LATE, CNT_PF_RETRIES,
      CNT_PF_RETRY_LOST
  };

  function automatic bit prefetch_stopped(int eye);
    foreach (tb_case.eye[eye].shadow_reg[i])
    if (tb_case.eye[eye].shadow_reg[i] == PREFETCH_OFFSET) return 1'b0;
    return (tb_case.eye[eye].reg_get(PREFETCH_OFFSET, 32'h4) & 32'hF) == 0;
  endfunction

  function automatic longint reg_address(int eye, int offset, int low_bits);
    longint low = longint'(eye_reg(eye, offset)) & ~((longint'(1) << low_bits) - 1);
    return (longint'(eye_reg(eye, offset + 4) & 32'hFF) << 32) | (low & 64'hFFFF_FFFF);
  endfunction

  function automatic int source_width(int eye);
    return int'(eye_reg(eye, 'h020) & 32'h1FFF);
  endfunction

  function automatic int source_height(int eye);
    return int'((eye_reg(eye, 'h020) >> 16) & 32'h1FFF);
  endfunction

  // ==========================================================================
  // Tile decode from memory, independent of the engine
  // ==========================================================================

  function automatic longint header_sector_address(int eye, int tx, int ty);
    int tiles_per_row = source_width(eye) / 8;
    int sectors_per_row = (tiles_per_row + 7) / 8;
    return reg_address(eye, 'h018, 5) + 32 * longint'(sectors_per_row * (ty / 4) + tx / 8);
  endfunction

  function automatic byte unsigned header_of(int eye, int tx, int ty);
    return pa_tb_mem_pkg::mem_byte(eye, header_sector_address(eye, tx, ty) + 8 * (ty % 4) + tx % 8
                                   );
  endfunction

  // Decodes a tile into tile_texel; returns 1 when the tile completes as an
  // error tile in the given frame
  function automatic bit decode_tile(int eye, int tx, int ty, int frame);
    int tiles_per_row = source_width(eye) / 8;
    longint sector_address = header_sector_address(eye, tx, ty);
    byte unsigned header = header_of(eye, tx, ty);
    int mode = int'(header >> 6);
    int sectors = int'(header & 8'h7) + 1;
    longint slot = reg_address(eye, 'h010, 8) + 256 * longint'(tiles_per_row * ty + tx);
    bit [2047:0] data;
    int widths[3];
    int bases[3];
    int position;

    if (pa_tb_mem_pkg::mem_range_fails(eye, sector_address, sector_address + 32, frame)) return 1;
    if (mode == 3 || (header & 8'h38) != 0) return 1;
    if (mode == 0 && sectors != 1) return 1;
    if (mode == 2 && sectors != 8) return 1;
    if (pa_tb_mem_pkg::mem_range_fails(eye, slot, slot + 32 * sectors, frame)) return 1;
    for (int word = 0; word < 8; word++) data[256*word+:256] = pa_tb_mem_pkg::mem_word(
        eye, slot + 32 * word);

    for (int p = 0; p < 64; p++) begin
      bit [29:0] pixel = mode == 0 ? data[29:0] : data[32*p+:30];
      for (int channel = 0; channel < 3; channel++)
      tile_texel[p][channel] = int'(pixel[10*channel+:10]);
    end
    if (mode != 1) return 0;

    for (int channel = 0; channel < 3; channel++) begin
      bases[channel]  = int'(data[14*channel+:10]);
      widths[channel] = int'(data[14*channel+10+:4]);
      if (widths[channel] > 10) return 1;
    end
    if (48 + 64 * (widths[0] + widths[1] + widths[2]) > 256 * sectors) return 1;
    position = 48;
    for (int p = 0; p < 64; p++) begin
      for (int channel = 0; channel < 3; channel++) begin
        int residual = 0;
        for (int b = 0; b < widths[channel]; b++) residual |= int'(data[position+b]) << b;
        position += widths[channel];
        tile_texel[p][channel] = (bases[channel] + residual) % 1024;
      end
    end
    return 0;
  endfunction

  // Any residual tile whose header is well formed but whose stream fails
  function automatic bit stream_errors(int eye);
    int tiles_per_row = source_width(eye) / 8;
    int tile_rows = source_height(eye) / 8;
    if (stream_error_known[eye]) return stream_error_seen[eye];
    stream_error_known[eye] = 1'b1;
    stream_error_seen[eye]  = 1'b0;
    for (int ty = 0; ty < tile_rows; ty++) begin
      for (int tx = 0; tx < tiles_per_row; tx++) begin
        byte unsigned header = header_of(eye, tx, ty);
        if (header[7:6] == 2'd1 && header[5:3] == 3'd0 && decode_tile(eye, tx, ty, -1))
          stream_error_seen[eye] = 1'b1;
      end
    end
    return stream_error_seen[eye];
  endfunction

  // Any tile of the eye buffer whose header alone makes it an error tile
  function automatic bit any_bad_header(int eye);
    int tiles_per_row = source_width(eye) / 8;
    int tile_rows = source_height(eye) / 8;
    for (int ty = 0; ty < tile_rows; ty++) begin
      for (int tx = 0; tx < tiles_per_row; tx++) begin
        if (decode_tile(eye, tx, ty, -1)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Header sectors returned in a frame
  // ==========================================================================

  // Reads of the previous frame can still be offered until the frame start
  // has crossed into the core, so the count of a frame starts this long after
  // the display frame start.
  localparam longint HEADER_BASE_MARGIN_PS = 2 * LATCH_MARGIN_PS;

  // First active line at which the frame of the eye may abort, vact when the
  // case expects it to run to its end
  function automatic int abort_line(int eye, int frame);
    string kind = tb_case.eye[eye].expect_kind.exists(frame) ? tb_case.eye[eye].expect_kind[frame] :
        "none";
    int line = (kind == "exact" || kind == "accuracy" || kind == "stream") ? tb_case.vact : 0;
    foreach (tb_case.eye[eye].toggles[t]) begin
      if (tb_case.eye[eye].toggles[t].frame == frame && tb_case.eye[eye].toggles[t].line < line)
        line = tb_case.eye[eye].toggles[t].line;
    end
    return line;
  endfunction

  // A header read in flight at the base, or offered then and accepted later,
  // may belong to the previous frame. Header reads are one beat, so the
  // reads in flight are the reads accepted and not yet answered.
  function automatic bit header_count_ok(int eye);
    longint beats = pa_tb_mem_pkg::mem_beats[eye][CLIENT_HEADER] - header_beats_base[eye];
    longint failed = pa_tb_mem_pkg::mem_failed_reads[eye][CLIENT_HEADER] - header_failed_base[eye];
    return beats - failed - header_flight_base[eye] - 1 > 0;
  endfunction

  // A header sector read of the frame returned without error before any
  // abort, so a header cache line holds it as valid
  function automatic bit header_returned(int eye, int frame);
    if (header_frame[eye] != frame || header_epoch[eye] != epoch) return 1'b0;
    return header_frozen[eye] ? header_frozen_ok[eye] : header_count_ok(eye);
  endfunction

  task automatic header_service(int eye);
    header_frame[eye] = -1;
    forever begin
      @(posedge clk);
      if (!programmed || !disp_running || disp_frame < 0) continue;

      // Close the previous frame
      if (disp_frame != header_frame[eye] && header_frame[eye] >= 0) begin
        if (!header_frozen[eye] && header_epoch[eye] == epoch && header_count_ok(eye))
          header_complete_ok[frame_key(eye, header_frame[eye])] = 1'b1;
        header_frozen[eye] = 1'b1;
        header_frozen_ok[eye] = 1'b0;
      end

      // Base of the current frame
      if (disp_frame != header_frame[eye]) begin
        longint start_ps = frame_start_time(disp_frame);
        if (start_ps < 0 || now_ps() < start_ps + HEADER_BASE_MARGIN_PS) continue;
        header_frame[eye] = disp_frame;
        header_epoch[eye] = epoch;
        header_beats_base[eye] = pa_tb_mem_pkg::mem_beats[eye][CLIENT_HEADER];
        header_failed_base[eye] = pa_tb_mem_pkg::mem_failed_reads[eye][CLIENT_HEADER];
        header_flight_base[eye] = pa_tb_mem_pkg::mem_reads[eye][CLIENT_HEADER] -
            pa_tb_mem_pkg::mem_beats[eye][CLIENT_HEADER];
        header_frozen[eye] = 1'b0;
        continue;
      end

      // Answers after a possible abort are dropped, so the count stops there
      if (!header_frozen[eye] && active_line() >= abort_line(eye, disp_frame)) begin
        header_frozen_ok[eye] = header_count_ok(eye);
        header_frozen[eye] = 1'b1;
      end
    end
  endtask

  // Some frame since the last clear that ran to its end without an expected
  // abort had a header sector returned, so a demand lookup took place
  function automatic bit lookups_expected(int eye, int frame);
    foreach (frame_start_ps[f]) begin
      if (f > frame || frame_start_ps[f] <= clear_ps[eye]) continue;
      if (eye_idle.exists(frame_key(eye, f)) || abort_line(eye, f) < tb_case.vact) continue;
      if (f == frame ? header_returned(eye, f) : header_complete_ok.exists(frame_key(eye, f)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Debug window
  // ==========================================================================

  // A check started in a frame can outlast it, and a debug result then
  // belongs to that frame or a later one, up to the current display frame
  function automatic int frame_since(int frame);
    return disp_frame > frame ? disp_frame : frame;
  endfunction

  function automatic int sector_fail_frames(int eye, longint address, int first, int last);
    int count = 0;
    for (int f = first; f <= last; f++)
    count += int'(pa_tb_mem_pkg::mem_range_fails(eye, address, address + 32, f));
    return count;
  endfunction

  task automatic debug_read(int eye, int target, longint address, output bit [255:0] data,
                            output bit err, output bit ok);
    bit [15:0] base = eye_base(eye);
    bit [31:0] ctrl;
    bit [31:0] word;
    int waited = 0;
    data = '0;
    err  = 1'b0;

    bus_acquire(OWNER_DEBUG);
    reg_write(base + EYE_DBG_ADDR_LO, 32'(address), ok);
    if (ok) reg_write(base + EYE_DBG_ADDR_HI, 32'((address >> 32) & 'hFF), ok);
    if (ok) reg_write(base + EYE_DBG_CTRL, 32'h1 | (32'(target) << 4), ok);
    bus_release(OWNER_DEBUG);
    if (!ok) return;

    forever begin
      wait_clocks(DEBUG_POLL_CLOCKS);
      waited += DEBUG_POLL_CLOCKS + 2;
      bus_acquire(OWNER_DEBUG);
      reg_read(base + EYE_DBG_CTRL, ctrl, ok);
      bus_release(OWNER_DEBUG);
      if (!ok) return;
      if (!ctrl[8] && ctrl[9]) break;
      if (waited > DEBUG_TIMEOUT_CLOCKS) begin
        tb_error($sformatf(
                 "eye %0d debug read of target %0d at %h never completed, DBG_CTRL %h",
                 eye,
                 target,
                 address,
                 ctrl
                 ));
        ok = 1'b0;
        return;
      end
    end
    if (int'(ctrl[5:4]) != target)
      tb_error($sformatf("eye %0d DBG_CTRL target reads %0d, expected %0d", eye, ctrl[5:4], target));
    err = ctrl[10];

    bus_acquire(OWNER_DEBUG);
    for (int k = 0; k < 8 && ok; k++) begin
      reg_read(base + EYE_DBG_DATA0 + 16'(4 * k), word, ok);
      data[32*k+:32] = word;
    end
    bus_release(OWNER_DEBUG);
  endtask

  task automatic check_debug_memory(int eye, int frame, output bit ok);
    longint addresses[$];
    bit [255:0] data;
    bit err;
    longint hdr = reg_address(eye, 'h018, 5);
    longint eb = reg_address(eye, 'h010, 8);
    int tiles = (source_width(eye) / 8) * (source_height(eye) / 8);
    ok = 1'b1;

    addresses.push_back(hdr);
    addresses.push_back(eb + 256 * longint'(rng.range(0, tiles - 1)) + 32 * rng.range(0, 7));
    for (int layer = 0; layer < 3; layer++) begin
      if (eye_reg(eye, 'h040 + 'h20 * layer) & 1)
        addresses.push_back(reg_address(eye, 'h044 + 'h20 * layer, 5));
    end
    foreach (tb_case.eye[eye].errs[i]) begin
      pa_tb_err range = tb_case.eye[eye].errs[i];
      if (frame >= range.first_frame && frame <= range.last_frame)
        addresses.push_back(range.lo & ~longint'(31));
    end

    // The memory model answers with the error ranges of the display frame in
    // which it accepts the address, which may be any frame the read spans
    foreach (addresses[i]) begin
      int first = disp_frame < 0 ? 0 : disp_frame;
      int last;
      int injected;
      bit allowed = 1'b0;
      debug_read(eye, DBG_MEMORY, addresses[i], data, err, ok);
      if (!ok) return;
      last = disp_frame < 0 ? 0 : disp_frame;
      injected = pa_tb_mem_pkg::mem_injected(eye, addresses[i], first);
      for (int f = first; f <= last; f++) begin
        int answer = pa_tb_mem_pkg::mem_injected(eye, addresses[i], f);
        if (err == (answer != 0)) begin
          allowed = 1'b1;
          injected = answer;
        end
      end
      if (!allowed)
        tb_error($sformatf(
                 "eye %0d debug MEMORY read of %h in frame %0d: ERR %0b, memory answered %s",
                 eye,
                 addresses[i],
                 first,
                 err,
                 injected == 2 ? "DECERR" : injected == 1 ? "SLVERR" : "OKAY"
                 ));
      else if (!err && data !== pa_tb_mem_pkg::mem_word(eye, addresses[i]))
        tb_error($sformatf(
                 "eye %0d debug MEMORY read of %h returned %h, memory holds %h",
                 eye,
                 addresses[i],
                 data,
                 pa_tb_mem_pkg::mem_word(
                     eye, addresses[i]
                 )
                 ));
      $fwrite(checks_fd[eye], "%0d debug memory %h err %0b expected %0b\n", frame, addresses[i],
              err, injected != 0);
    end
  endtask

  // A valid slot's store rows must hold the tile that memory decodes to; the
  // entry is read again after the rows and a changed entry voids the compare.
  task automatic check_debug_cache(int eye, int frame, output bit ok);
    bit [255:0] data;
    bit [255:0] again;
    bit err;
    int compared = 0;
    int tiles_per_row = source_width(eye) / 8;
    int tile_rows = source_height(eye) / 8;
    int states[4] = '{0, 0, 0, 0};
    int texel[64][3];
    ok = 1'b1;

    for (int attempt = 0; attempt < SLOT_TRIES && compared < STORE_SLOTS; attempt++) begin
      int slot = int'(rng.range(0, SLOTS - 1));
      int state, tx, ty;
      int last;
      bit error_any = 1'b0;
      bit clean_any = 1'b0;
      bit mismatch = 1'b0;
      string first_wrong = "";

      debug_read(eye, DBG_DIRECTORY, longint'(slot), data, err, ok);
      if (!ok) return;
      if (err) tb_error($sformatf("eye %0d debug DIRECTORY read of slot %0d set ERR", eye, slot));
      last = frame_since(frame);
      state = int'(data[1:0]);
      tx = int'(data[10:2]);
      ty = int'(data[19:11]);
      states[state]++;
      if (state == SLOT_INVALID) begin
        if (data[60:58] != 3'b000)
          tb_error($sformatf(
                   "eye %0d slot %0d invalid with PIN_VALID, HELD or PREFETCHED set: %h",
                   eye,
                   slot,
                   data[63:0]
                   ));
        continue;
      end
      if (tx >= tiles_per_row || ty >= tile_rows) begin
        tb_error($sformatf(
                 "eye %0d slot %0d holds tile (%0d, %0d) outside the source", eye, slot, tx, ty));
        continue;
      end
      if (state == SLOT_PENDING) continue;

      // Other checks decode tiles into tile_texel while this one waits on its
      // debug reads, so the tile is copied at once
      for (int f = frame; f <= last; f++) begin
        if (decode_tile(eye, tx, ty, f)) error_any = 1'b1;
        else begin
          clean_any = 1'b1;
          texel = tile_texel;
        end
      end
      if (state == SLOT_ERROR) begin
        if (!error_any)
          tb_error($sformatf(
                   "eye %0d frame %0d slot %0d holds tile (%0d, %0d) as an error tile, memory decodes it",
                   eye,
                   frame,
                   slot,
                   tx,
                   ty
                   ));
        continue;
      end
      if (!clean_any) begin
        tb_error($sformatf(
                 "eye %0d frame %0d slot %0d holds tile (%0d, %0d) as valid, expected an error tile",
                 eye,
                 frame,
                 slot,
                 tx,
                 ty
                 ));
        continue;
      end

      for (int plane = 0; plane < 3 && ok; plane++) begin
        for (int pair = 0; pair < 4 && ok; pair++) begin
          debug_read(eye, DBG_TILE_STORE, longint'((plane << 12) | (slot << 2) | pair), again, err,
                     ok);
          if (!ok) return;
          for (int r = 0; r < 2; r++) begin
            for (int c = 0; c < 8; c++) begin
              int expected = texel[8*(2*pair+r)+c][plane];
              int got = int'(again[10*(8*r+c)+:10]);
              if (got != expected && !mismatch) begin
                mismatch = 1'b1;
                first_wrong = $sformatf(
                    "plane %0d row %0d column %0d reads %0d, expected %0d",
                    plane,
                    2 * pair + r,
                    c,
                    got,
                    expected
                );
              end
            end
          end
          if (err) tb_error($sformatf("eye %0d debug TILE_STORE read set ERR", eye));
        end
      end
      debug_read(eye, DBG_DIRECTORY, longint'(slot), again, err, ok);
      if (!ok) return;
      if (again[35:0] != data[35:0]) continue;
      compared++;
      if (mismatch)
        tb_error($sformatf(
                 "eye %0d frame %0d slot %0d tile (%0d, %0d): %s",
                 eye,
                 frame,
                 slot,
                 tx,
                 ty,
                 first_wrong
                 ));
      $fwrite(checks_fd[eye], "%0d debug store slot %0d tile %0d %0d %s\n", frame, slot, tx, ty,
              mismatch ? "wrong" : "exact");
    end

    // Plane 3 does not exist and reads zero
    debug_read(eye, DBG_TILE_STORE, longint'(3 << 12), data, err, ok);
    if (!ok) return;
    if (data != '0) tb_error($sformatf("eye %0d debug TILE_STORE plane 3 reads %h", eye, data));

    $fwrite(checks_fd[eye], "%0d debug directory invalid %0d pending %0d valid %0d error %0d compared %0d\n",
            frame, states[0], states[1], states[2], states[3], compared);
    if (compared == 0 && states[SLOT_VALID] > 0)
      tb_note($sformatf("eye %0d frame %0d: every valid slot changed during its store read", eye,
                        frame));
  endtask

  // Each line is read as status, sector and status again, and a line that
  // changed between the two status reads is skipped
  task automatic check_debug_headers(int eye, int frame, output bit ok);
    bit [255:0] data;
    bit [255:0] status;
    bit [255:0] again;
    bit err;
    int states[4] = '{0, 0, 0, 0};
    int changed = 0;
    int failed = 0;
    longint hdr = reg_address(eye, 'h018, 5);
    int sectors_per_row = (source_width(eye) / 8 + 7) / 8;
    int sector_rows = (source_height(eye) / 8 + 3) / 4;
    int scan_frame = frame_since(frame);
    bit returned = header_returned(eye, scan_frame);
    bit ended = 1'b0;
    ok = 1'b1;

    for (int line = 0; line < HDR_LINES; line++) begin
      int state, column, row, last;
      longint address;
      string name;
      debug_read(eye, DBG_HDR_CACHE, longint'(line | 'h80), status, err, ok);
      if (ok) failed += int'(err);
      if (ok) debug_read(eye, DBG_HDR_CACHE, longint'(line), data, err, ok);
      if (ok) failed += int'(err);
      if (ok) debug_read(eye, DBG_HDR_CACHE, longint'(line | 'h80), again, err, ok);
      if (!ok) return;
      failed += int'(err);

      // The next frame start empties the cache, so a valid line is expected
      // only of a scan within one frame
      last = frame_since(frame);
      if (last != scan_frame) ended = 1'b1;
      if (again[22:0] != status[22:0]) begin
        changed++;
        continue;
      end
      state = int'(status[1:0]);
      column = int'(status[13:8]);
      row = int'(status[22:16]);
      address = hdr + 32 * longint'(sectors_per_row * row + column);
      name = $sformatf("eye %0d frame %0d HDR_CACHE line %0d", eye, frame, line);
      states[state]++;
      if (status[255:23] != '0 || status[7:3] != '0 || (status[15:14] != '0))
        tb_error($sformatf("%s status has reserved bits set: %h", name, status[63:0]));
      if (state == 0) begin
        if (column != 0 || row != 0 || data != '0)
          tb_error($sformatf("%s invalid but reads sector (%0d, %0d) data %h", name, column, row,
                             data[63:0]));
        continue;
      end
      if (column % (HDR_LINES / 4) != line / 4 || column >= sectors_per_row ||
          row >= sector_rows)
        tb_error($sformatf("%s holds sector (%0d, %0d), not one of its set", name, column, row));
      if (state != 2) begin
        if (data != '0)
          tb_error($sformatf("%s in state %0d returns nonzero data %h", name, state, data[63:0]));
        if (state == 3 && sector_fail_frames(eye, address, frame, last) == 0)
          tb_error($sformatf("%s is bad, but sector %h reads without error", name, address));
        continue;
      end
      if (sector_fail_frames(eye, address, frame, last) == last - frame + 1)
        tb_error($sformatf("%s is valid, but the read of sector %h fails", name, address));
      else if (data != pa_tb_mem_pkg::mem_word(eye, address))
        tb_error($sformatf(
                 "%s returns %h, sector %h holds %h",
                 name,
                 data[63:0],
                 address,
                 pa_tb_mem_pkg::mem_word(
                     eye, address
                 ) & 64'hFFFF_FFFF_FFFF_FFFF
                 ));
    end
    $fwrite(checks_fd[eye],
            "%0d debug header lines invalid %0d pending %0d valid %0d bad %0d changed %0d err %0d scanned in frame %0d returned %0b%s\n",
            frame, states[0], states[1], states[2], states[3], changed, failed, scan_frame,
            returned, ended ? " frame ended during the scan" : "");
    if (failed > 0)
      tb_error($sformatf(
               "eye %0d frame %0d: %0d HDR_CACHE reads completed with ERR", eye, frame, failed));
    if (states[2] == 0 && returned && !ended)
      tb_error($sformatf(
               "eye %0d frame %0d: no HDR_CACHE line is valid after a header sector of frame %0d returned",
               eye,
               frame,
               scan_frame
               ));
  endtask

  task automatic debug_service();
    bit ok;
    for (int frame = 0; frame < tb_case.frames; frame++) begin
      int my_epoch;
      do
      @(posedge clk);
      while (!(programmed && disp_running && disp_frame >= frame &&
               active_line() >= tb_case.vact / 2));
      if (disp_frame != frame || reset_frame.exists(frame)) continue;
      my_epoch = epoch;
      for (int e = 0; e < EYES && epoch == my_epoch; e++) begin
        if (!tb_case.eye[e].en || eye_idle.exists(frame_key(e, frame))) continue;
        check_debug_memory(e, frame, ok);
        if (ok) check_debug_cache(e, frame, ok);
        if (ok) check_debug_headers(e, frame, ok);
        if (ok) tb_note($sformatf("eye %0d debug targets read in frame %0d", e, frame));
      end
    end
  endtask

  // ==========================================================================
  // Directory reads about the frame start
  // ==========================================================================

  // A DIRECTORY read is started at a clock about the swap cycle of each frame
  // of a sweep, one clock later each frame. Right after its DONE a second
  // DIRECTORY read follows, of the same slot at once in the first pass of
  // the sweep and of the slot with the other column parity in the second,
  // after its address write. Each entry must be one that its slot can hold.
  // The swap cycle of each frame is dated afterwards from the rise of
  // irq_eye for FRAME_START. Later in the frame the ways of one set are read
  // to find filled slots for the reads of later frames.
  localparam int DIR_DONE_CLOCKS = 64;
  localparam int SWEEP_GRAB_CLOCKS = 24;
  localparam int SWEEP_EDGE_CLOCKS = 2;
  localparam int DIR_HALF_SLOTS = SLOTS / 2;
  localparam int DIR_SETS = DIR_HALF_SLOTS / 8;

  localparam int KNOWN_SLOTS = 32;
  localparam int SURVEY_CLOCKS = 300;

  int sweep_offsets[EYES][int];
  int sweep_known[EYES][$];
  int sweep_reads[EYES];
  int sweep_frames[EYES];
  int sweep_valid[EYES];

  function automatic string dir_entry_fault(int eye, int slot, bit [63:0] entry);
    int state = int'(entry[1:0]);
    int tx = int'(entry[10:2]);
    int ty = int'(entry[19:11]);
    if (state == SLOT_INVALID) begin
      if (entry[60:58] != 3'b000) return "invalid with PIN_VALID, HELD or PREFETCHED set";
      return "";
    end
    if (tx >= source_width(eye) / 8 || ty >= source_height(eye) / 8)
      return $sformatf("tile (%0d, %0d) outside the source", tx, ty);
    if (tx % 2 != slot / DIR_HALF_SLOTS)
      return $sformatf("tile (%0d, %0d) of the other directory half", tx, ty);
    if ((tx / 2 + ty) % DIR_SETS != (slot % DIR_HALF_SLOTS) / 8)
      return $sformatf("tile (%0d, %0d) of set %0d", tx, ty, (tx / 2 + ty) % DIR_SETS);
    return "";
  endfunction

  // Tile of a recent tile read or of a recent header sector, -1 if none
  function automatic int recent_tile(int eye, output int tx, output int ty);
    int tiles_per_row = source_width(eye) / 8;
    int tile_rows = source_height(eye) / 8;
    int tiles = pa_tb_mem_pkg::mem_recent_tiles[eye].size();
    int sectors = pa_tb_mem_pkg::mem_recent_headers[eye].size();
    longint index;
    if (tiles > 0 && (sectors == 0 || rng.chance(70))) begin
      index = (pa_tb_mem_pkg::mem_recent_tiles[eye][rng.range(0, longint'(tiles) - 1)] -
               reg_address(eye, 'h010, 8)) / 256;
      tx = int'(index % tiles_per_row);
      ty = int'(index / tiles_per_row);
    end else if (sectors > 0) begin
      index = (pa_tb_mem_pkg::mem_recent_headers[eye][rng.range(0, longint'(sectors) - 1)] -
               reg_address(eye, 'h018, 5)) / 32;
      tx = 8 * int'(index % ((tiles_per_row + 7) / 8)) + int'(rng.range(0, 7));
      ty = 4 * int'(index / ((tiles_per_row + 7) / 8)) + int'(rng.range(0, 3));
      if (tx >= tiles_per_row) tx = tiles_per_row - 1;
      if (ty >= tile_rows) ty = tile_rows - 1;
    end else begin
      return -1;
    end
    return 0;
  endfunction

  function automatic int set_slot(int tx, int ty, int way);
    return (tx % 2) * DIR_HALF_SLOTS + 8 * ((tx / 2 + ty) % DIR_SETS) + way;
  endfunction

  // A slot found filled by an earlier read, a slot that may hold a recent
  // tile, or any slot
  function automatic int sweep_slot(int eye);
    int tx, ty;
    int known = sweep_known[eye].size();
    if (known > 0 && rng.chance(60)) return sweep_known[eye][rng.range(0, longint'(known) - 1)];
    if (recent_tile(eye, tx, ty) < 0 || rng.chance(20)) return int'(rng.range(0, longint'(SLOTS) - 1));
    return set_slot(tx, ty, int'(rng.range(0, 7)));
  endfunction

  function automatic void sweep_learn(int eye, int slot, bit [63:0] entry);
    if (entry[1:0] == SLOT_INVALID) return;
    foreach (sweep_known[eye][i]) if (sweep_known[eye][i] == slot) return;
    sweep_known[eye].push_back(slot);
    if (sweep_known[eye].size() > KNOWN_SLOTS) void'(sweep_known[eye].pop_front());
  endfunction

  // FRAME_START is set at the end of the swap cycle and irq_eye is
  // registered from it, so the swap cycle lies 2 clocks before the rise
  function automatic longint swap_edge(int eye, int frame);
    longint start_ps = frame_start_ps.exists(frame) ? frame_start_ps[frame] : -1;
    longint rise = start_ps < 0 ? -1 : irq_rise_in(eye, start_ps, start_ps + 64 * P);
    return rise < 0 ? -1 : rise - 2 * P;
  endfunction

  // The swap cycle follows the display frame start by a synchronizer, so it
  // is the first core edge at least the shortest delay seen so far after
  // that start. Edges are at core_phase modulo P.
  function automatic longint sweep_swap(int eye, int frame, longint core_phase);
    longint start_ps = frame_start_time(frame);
    longint delay = -1;
    longint after;
    for (int f = 0; f < frame; f++) begin
      longint swap_ps = swap_edge(eye, f);
      if (swap_ps >= 0 && (delay < 0 || swap_ps - frame_start_ps[f] < delay))
        delay = swap_ps - frame_start_ps[f];
    end
    if (start_ps < 0) return -1;
    if (delay < 0) return swap_time(eye, frame);
    after = start_ps + delay - core_phase;
    return core_phase + ((after + P - 1) / P) * P;
  endfunction

  // Polls DBG_CTRL back to back until DONE
  task automatic dir_wait(int eye, string name, output int clocks, output bit ok);
    bit [31:0] ctrl;
    longint start_ps = now_ps();
    do begin
      reg_read(eye_base(eye) + EYE_DBG_CTRL, ctrl, ok);
      if (!ok) return;
    end while ((ctrl[8] || !ctrl[9]) && now_ps() < start_ps + DIR_DONE_CLOCKS * P);
    clocks = int'((now_ps() - start_ps) / P);
    if (ctrl[8] || !ctrl[9]) begin
      tb_error($sformatf("%s not done within %0d clocks, DBG_CTRL %h", name, DIR_DONE_CLOCKS,
                         ctrl));
      ok = 1'b0;
    end else if (int'(ctrl[5:4]) != DBG_DIRECTORY || ctrl[10]) begin
      tb_error($sformatf("%s completed with DBG_CTRL %h", name, ctrl));
    end
  endtask

  task automatic dir_result(int eye, int slot, string name, output bit [63:0] entry,
                            output bit ok);
    string fault;
    bit [31:0] word;
    reg_read(eye_base(eye) + EYE_DBG_DATA0, word, ok);
    entry[31:0] = word;
    if (ok) reg_read(eye_base(eye) + EYE_DBG_DATA0 + 16'h4, word, ok);
    entry[63:32] = word;
    if (!ok) return;
    fault = dir_entry_fault(eye, slot, entry);
    if (fault != "") tb_error($sformatf("%s of slot %0d returned %h: %s", name, slot, entry, fault));
    sweep_learn(eye, slot, entry);
  endtask

  // Every way of the set of a recent tile, read once the frame has filled
  // slots, so that later sweep reads can pick filled slots
  task automatic dir_survey(int eye, int frame, output bit ok);
    int clocks;
    bit [63:0] entry;
    int tx, ty;
    ok = 1'b1;
    if (recent_tile(eye, tx, ty) < 0) return;
    bus_acquire(OWNER_SWEEP);
    for (int way = 0; way < 8 && ok; way++) begin
      string name = $sformatf("eye %0d frame %0d DIRECTORY survey", eye, frame);
      reg_write(eye_base(eye) + EYE_DBG_ADDR_LO, 32'(set_slot(tx, ty, way)), ok);
      if (ok) reg_write(eye_base(eye) + EYE_DBG_CTRL, 32'h1 | (DBG_DIRECTORY << 4), ok);
      if (ok) dir_wait(eye, name, clocks, ok);
      if (ok) dir_result(eye, set_slot(tx, ty, way), name, entry, ok);
    end
    bus_release(OWNER_SWEEP);
  endtask

  task automatic dbg_start_service(int eye);
    bit ok;
    foreach (tb_case.eye[eye].dbg_sweeps[i]) begin
      pa_tb_dbg_sweep item = tb_case.eye[eye].dbg_sweeps[i];
      int span = item.high - item.low + 1;
      for (int frame = item.first; frame <= item.last; frame++) begin
        int offset = item.low + (frame - item.first) % span;
        bit same_slot = ((frame - item.first) / span) % 2 == 0;
        int slot = sweep_slot(eye);
        int second = same_slot ? slot : slot ^ DIR_HALF_SLOTS;
        int clocks[2];
        bit [63:0] entry;
        int states[2] = '{0, 0};
        longint target;
        longint core_phase;
        longint access_ps;
        longint swap_ps;
        string name = $sformatf("eye %0d frame %0d DIRECTORY read at swap %0d", eye, frame,
                                offset);

        do begin
          @(posedge clk);
          core_phase = now_ps() % P;
          target = sweep_swap(eye, frame, core_phase) + longint'(offset) * P;
        end while (!(programmed && disp_running && disp_frame >= frame - 1 && target > 0 &&
                     now_ps() >= target - SWEEP_GRAB_CLOCKS * P));
        bus_acquire(OWNER_SWEEP);
        reg_write(eye_base(eye) + EYE_DBG_ADDR_LO, 32'(slot), ok);
        if (ok) reg_write(eye_base(eye) + EYE_DBG_ADDR_HI, 32'h0, ok);
        target = sweep_swap(eye, frame, core_phase) + longint'(offset) * P;
        if (ok && now_ps() > target - 2 * P) begin
          tb_error($sformatf("%s could not be placed", name));
          ok = 1'b0;
        end
        if (ok) begin
          wait_access_at(target);
          reg_write(eye_base(eye) + EYE_DBG_CTRL, 32'h1 | (DBG_DIRECTORY << 4), ok);
          access_ps = now_ps();
        end
        if (ok) dir_wait(eye, name, clocks[0], ok);

        // Second read right after DONE
        if (ok && !same_slot) begin
          dir_result(eye, slot, name, entry, ok);
          states[0] = int'(entry[1:0]);
          if (ok && entry[1:0] != SLOT_INVALID) sweep_valid[eye]++;
          if (ok) reg_write(eye_base(eye) + EYE_DBG_ADDR_LO, 32'(second), ok);
        end
        if (ok) reg_write(eye_base(eye) + EYE_DBG_CTRL, 32'h1 | (DBG_DIRECTORY << 4), ok);
        if (ok) dir_wait(eye, {name, ", then the read after its DONE"}, clocks[1], ok);
        if (ok)
          dir_result(eye, second, {name, ", then the read after its DONE"}, entry, ok);
        states[1] = int'(entry[1:0]);
        if (ok && entry[1:0] != SLOT_INVALID) sweep_valid[eye]++;
        bus_release(OWNER_SWEEP);
        if (!ok) continue;
        sweep_reads[eye]++;

        // Offset of the access from the swap cycle
        while (now_ps() < access_ps + 16 * P) @(posedge clk);
        swap_ps = swap_edge(eye, frame);
        if (swap_ps < 0) begin
          tb_note($sformatf("%s: no FRAME_START rise to date the swap", name));
          continue;
        end
        begin
          longint span_ps = access_ps - swap_ps;
          int measured = int'(span_ps >= 0 ? span_ps / P : -((P - 1 - span_ps) / P));
          sweep_frames[eye]++;
          if (sweep_offsets[eye].exists(measured)) sweep_offsets[eye][measured]++;
          else sweep_offsets[eye][measured] = 1;
          $fwrite(checks_fd[eye],
                  "%0d directory sweep asked %0d measured %0d slots %0d %0d states %0d %0d done %0d %0d clocks\n",
                  frame, offset, measured, slot, second, states[0], states[1], clocks[0],
                  clocks[1]);
        end

        while (now_ps() < access_ps + SURVEY_CLOCKS * P) @(posedge clk);
        dir_survey(eye, frame, ok);
      end
    end
  endtask

  // The sweep must have reached every clock of its range inside its edges
  function automatic void sweep_analysis();
    for (int e = 0; e < EYES; e++) begin
      int low = 1000;
      int high = -1000;
      int frames = 0;
      string missed = "";
      if (tb_case.eye[e].dbg_sweeps.size() == 0) continue;
      foreach (tb_case.eye[e].dbg_sweeps[i]) begin
        frames += tb_case.eye[e].dbg_sweeps[i].last - tb_case.eye[e].dbg_sweeps[i].first + 1;
        if (tb_case.eye[e].dbg_sweeps[i].low + SWEEP_EDGE_CLOCKS < low)
          low = tb_case.eye[e].dbg_sweeps[i].low + SWEEP_EDGE_CLOCKS;
        if (tb_case.eye[e].dbg_sweeps[i].high - SWEEP_EDGE_CLOCKS > high)
          high = tb_case.eye[e].dbg_sweeps[i].high - SWEEP_EDGE_CLOCKS;
      end
      for (int k = low; k <= high; k++) begin
        if (!sweep_offsets[e].exists(k)) missed = {missed, $sformatf(" %0d", k)};
      end
      tb_note($sformatf(
              "eye %0d directory sweep: %0d frames dated, %0d entries not invalid, %0d filled slots found",
              e,
              sweep_frames[e],
              sweep_valid[e],
              sweep_known[e].size()
              ));
      if (sweep_reads[e] != frames)
        tb_error($sformatf("eye %0d directory sweep completed %0d of %0d frames", e,
                           sweep_reads[e], frames));
      if (missed != "")
        tb_error($sformatf("eye %0d directory sweep never reached the swap offsets%s", e, missed));
    end
  endfunction

  // ==========================================================================
  // Counter comparison at the end of each frame
  // ==========================================================================

  // Trailing run of fallback quads in a dumped frame
  function automatic longint fallback_tail(int eye, int frame);
    int fd = $fopen($sformatf("%s/eye%0d_frame%0d.hex", out_dir, eye, frame), "r");
    bit [29:0] color = 30'(eye_reg(eye, 'h02C));
    string pattern = $sformatf("%030h", {color, color, color, color});
    string line;
    longint run = 0;
    if (fd == 0) return -1;
    while ($fgets(line, fd) > 0) begin
      if (line.len() >= 30 && line.substr(0, 29) == pattern) run++;
      else run = 0;
    end
    $fclose(fd);
    return run;
  endfunction

  // Row of a failed mesh burst. A burst that starts on the first beat of the
  // next row belongs to that row unless it can continue its own row.
  function automatic longint mesh_row_of(longint base, longint address);
    longint row = address >= base ? (address - base) / MESH_ROW_BYTES : 0;
    longint own = (base + MESH_ROW_BYTES * row) & ~longint'(31);
    longint next = (base + MESH_ROW_BYTES * (row + 1)) & ~longint'(31);
    if (address == next && (address - own) % 512 != 0 && address % 4096 != 0) row++;
    return row;
  endfunction

  function automatic int mesh_row_count(int eye, int first, int last);
    longint base = reg_address(eye, 'h030, 5);
    bit rows[longint];
    for (int i = first; i < last; i++) begin
      longint row = mesh_row_of(base, pa_tb_mem_pkg::mem_failed_mesh[eye][i]);
      rows[longint'(pa_tb_mem_pkg::mem_failed_mesh_frame[eye][i])*128+row] = 1'b1;
    end
    return rows.num();
  endfunction

  function automatic int layer_row_count(int eye, int first, int last);
    bit rows[longint];
    for (int i = first; i < last; i++) begin
      longint address = pa_tb_mem_pkg::mem_failed_layer[eye][i];
      longint frame = longint'(pa_tb_mem_pkg::mem_failed_layer_frame[eye][i]);
      for (int layer = 0; layer < 3; layer++) begin
        longint base = reg_address(eye, 'h044 + 'h20 * layer, 5);
        longint stride = longint'(eye_reg(eye, 'h04C + 'h20 * layer) & 32'hFFE0);
        longint lines = longint'((eye_reg(eye, 'h054 + 'h20 * layer) >> 16) & 32'hFFF);
        if (stride > 0 && address >= base && (address - base) / stride < lines)
          rows[(frame*4+layer)*4096+(address-base)/stride] = 1'b1;
      end
    end
    return rows.num();
  endfunction

  function automatic void expect_range(int eye, int frame, int index, longint value, longint low,
                                       longint high, string why);
    string text = low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
    $fwrite(checks_fd[eye], "%0d %s %0d expected %s %s\n", frame, counter_name_all(index), value,
            text, why);
    if (value < low || value > high)
      tb_error($sformatf(
               "eye %0d end of frame %0d: %s reads %0d, expected %s (%s)",
               eye,
               frame,
               counter_name_all(index),
               value,
               text,
               why
               ));
  endfunction

  function automatic string counter_name_all(int index);
    return counter_name(index);
  endfunction

  // Every retry and every lost report stands for a first prefetch lookup
  // that the directory accepted and dropped, and a retry allocates at most
  // once, so PREFETCH_FILLS + PF_RETRIES + PF_RETRY_LOST <= PF_LOOKUPS.
  function automatic void check_prefetch_relations(int eye, int frame,
                                                   longint value[ALL_COUNTERS], string when);
    longint slack = RETRY_SKEW + (soft_cleared[eye] ? CLEAR_CARRY : 0);
    longint lookups = value[CNT_PF_LOOKUPS];
    longint retries = value[CNT_PF_RETRIES];
    longint lost = value[CNT_PF_RETRY_LOST];
    longint fills = value[CNT_PREFETCH_FILLS];
    string where = $sformatf("eye %0d frame %0d %s", eye, frame, when);
    if (retries > lookups + slack)
      tb_error($sformatf("%s: PF_RETRIES %0d above PF_LOOKUPS %0d", where, retries, lookups));
    if (fills + retries + lost > lookups + slack)
      tb_error($sformatf(
               "%s: PREFETCH_FILLS %0d + PF_RETRIES %0d + PF_RETRY_LOST %0d above PF_LOOKUPS %0d",
               where,
               fills,
               retries,
               lost,
               lookups
               ));
    if (value[CNT_MISSES] > value[CNT_LOOKUPS])
      tb_error($sformatf(
               "%s: MISSES %0d above LOOKUPS %0d", where, value[CNT_MISSES], value[CNT_LOOKUPS]));
  endfunction

  // Outcome of the frames since the last clear, from the expectations of
  // the case. Fallback tails count for frames up to closed_through.
  class pa_tb_outcome;
    int frames_started;
    longint aborts_low, aborts_high;
    longint underflows_low, underflows_high;
    longint quads_low, quads_high;
    longint pixels;
    bit pixels_known;
    bit aborted;
  endclass

  function automatic pa_tb_outcome frame_outcome(int eye, int frame, int closed_through);
    pa_tb_outcome outcome = new();
    longint frame_quads = longint'(tb_case.hact) * tb_case.vact;
    outcome.pixels_known = 1'b1;
    outcome.quads_low = quads_carry_low[eye];
    outcome.quads_high = quads_carry_high[eye];
    foreach (frame_start_ps[f]) begin
      string kind;
      if (f > frame || frame_start_ps[f] <= clear_ps[eye]) continue;
      if (eye_idle.exists(frame_key(eye, f))) continue;
      // Disabling the eye can abort the frame that it has just finished
      foreach (tb_case.eye[eye].toggles[t]) begin
        if (tb_case.eye[eye].toggles[t].frame == f) outcome.aborts_high++;
      end
      outcome.frames_started++;
      kind = tb_case.eye[eye].expect_kind.exists(f) ? tb_case.eye[eye].expect_kind[f] : "none";
      if (kind == "exact" || kind == "accuracy" || kind == "stream") begin
        outcome.quads_low  += frame_quads;
        outcome.quads_high += frame_quads;
      end else if (kind == "exact_or_underflow") begin
        outcome.aborts_high++;
        outcome.underflows_high++;
        outcome.quads_high += frame_quads;
        outcome.pixels_known = 1'b0;
        outcome.aborted = 1'b1;
      end else if (kind == "underflow") begin
        outcome.aborts_low++;
        outcome.aborts_high++;
        outcome.underflows_low++;
        outcome.underflows_high++;
        outcome.quads_high += frame_quads;
        outcome.aborted = 1'b1;
        if (f <= closed_through) begin
          longint tail = fallback_tail_quads.exists(frame_key(eye, f)) ?
              longint'(fallback_tail_quads[frame_key(eye, f)]) : fallback_tail(eye, f);
          if (tail < 0) outcome.pixels_known = 1'b0;
          else outcome.pixels += 4 * tail;
        end else outcome.pixels_known = 1'b0;
      end else if (kind == "aborted" && reset_frame.exists(f) && reset_frame[f] == 1) begin
        // A display reset aborts the frame and streams nothing more of it
        outcome.aborts_low++;
        outcome.aborts_high++;
        outcome.underflows_high++;
        outcome.quads_high += frame_quads;
        outcome.aborted = 1'b1;
      end else begin
        outcome.aborts_high += 2;
        outcome.underflows_high++;
        outcome.quads_high += frame_quads;
        outcome.pixels_known = 1'b0;
        outcome.aborted = 1'b1;
      end
    end
    return outcome;
  endfunction

  function automatic void compare_counters(int eye, int frame, longint value[ALL_COUNTERS],
                                           bit [7:0] irq_bits);
    pa_tb_outcome outcome = frame_outcome(eye, frame, frame - 1);
    longint aborts_low = outcome.aborts_low, aborts_high = outcome.aborts_high;
    longint underflows_low = outcome.underflows_low, underflows_high = outcome.underflows_high;
    longint quads_high = outcome.quads_high;
    bit aborted = outcome.aborted;
    longint frame_quads = longint'(tb_case.hact) * tb_case.vact;
    longint clocks = (now_ps() - clear_ps[eye]) / P + 1;
    longint reads[CLIENTS], beats[CLIENTS], failed[CLIENTS], new_failed[CLIENTS];
    int mesh_reads, mesh_rows, layer_reads, layer_rows;

    for (int c = 0; c < CLIENTS; c++) begin
      reads[c] = pa_tb_mem_pkg::mem_reads[eye][c] - base_reads[eye][c];
      beats[c] = pa_tb_mem_pkg::mem_beats[eye][c] - base_beats[eye][c];
      failed[c] = pa_tb_mem_pkg::mem_failed_reads[eye][c] - base_failed[eye][c];
      new_failed[c] = pa_tb_mem_pkg::mem_failed_reads[eye][c] - seen_failed[eye][c];
      seen_failed[eye][c] = pa_tb_mem_pkg::mem_failed_reads[eye][c];
    end

    // The last quads of the frame and its fallback pixels can still be on
    // their way, so these are exact only in the next blanking
    expect_range(eye, frame, CNT_FRAMES, value[CNT_FRAMES], outcome.frames_started,
                 outcome.frames_started, "frame starts since the clear");
    expect_range(eye, frame, CNT_ABORTS, value[CNT_ABORTS], aborts_low, aborts_high,
                 "underflow and reset frames");
    expect_range(eye, frame, CNT_UNDERFLOWS, value[CNT_UNDERFLOWS], underflows_low,
                 underflows_high, "underflow frames");
    expect_range(eye, frame, CNT_UNDERFLOW_PIXELS, value[CNT_UNDERFLOW_PIXELS], outcome.pixels,
                 outcome.pixels + 4 * frame_quads * (underflows_high - underflows_low + 1),
                 "fallback pixels, frame still open");
    expect_range(eye, frame, CNT_QUADS_OUT, value[CNT_QUADS_OUT], 0, quads_high,
                 "quads of the frames, frame still open");
    expect_range(eye, frame, CNT_POSE_OVERRUNS, value[CNT_POSE_OVERRUNS], 0, 0, "no overrun");

    // Port counts from the memory model
    expect_range(eye, frame, CNT_TILE_READS, value[CNT_TILE_READS], reads[CLIENT_TILE],
                 reads[CLIENT_TILE], "tile reads at the port");
    expect_range(eye, frame, CNT_TILE_BEATS, value[CNT_TILE_BEATS], beats[CLIENT_TILE],
                 beats[CLIENT_TILE], "tile beats at the port");
    expect_range(eye, frame, CNT_HDR_READS, value[CNT_HDR_READS], reads[CLIENT_HEADER],
                 reads[CLIENT_HEADER], "header reads at the port");
    expect_range(eye, frame, CNT_MESH_BEATS, value[CNT_MESH_BEATS], beats[CLIENT_MESH],
                 beats[CLIENT_MESH], "mesh beats at the port");
    expect_range(eye, frame, CNT_LAYER_BEATS, value[CNT_LAYER_BEATS], beats[CLIENT_LAYER],
                 beats[CLIENT_LAYER], "layer beats at the port");

    // Failed reads are exact unless an abort may have dropped some
    expect_range(eye, frame, CNT_TILE_ERRORS, value[CNT_TILE_ERRORS],
                 aborted ? 0 : failed[CLIENT_TILE], failed[CLIENT_TILE], "failed tile reads");
    mesh_reads = int'(failed[CLIENT_MESH]);
    mesh_rows = mesh_row_count(eye, base_mesh_failed[eye], pa_tb_mem_pkg::mem_failed_mesh[eye].size());
    expect_range(eye, frame, CNT_MESH_ERRORS, value[CNT_MESH_ERRORS], aborted ? 0 : mesh_rows,
                 mesh_rows, "mesh rows with a failed read");
    layer_reads = int'(failed[CLIENT_LAYER]);
    layer_rows = layer_row_count(eye, base_layer_failed[eye], pa_tb_mem_pkg::mem_failed_layer[eye].size());
    expect_range(eye, frame, CNT_LAYER_ERRORS, value[CNT_LAYER_ERRORS], aborted ? 0 : layer_reads,
                 layer_reads, $sformatf("layer reads with a failed beat, in %0d rows", layer_rows));

    // Relations that the specification fixes between the cache counters
    // A residual tile whose stream is too long or too wide is a header error
    // found after its read, so it counts in TILE_READS and HDR_ERRORS
    expect_range(eye, frame, CNT_HDR_ERRORS, value[CNT_HDR_ERRORS],
                 aborted ? 0 : value[CNT_MISSES] + value[CNT_PREFETCH_FILLS] - value[CNT_TILE_READS],
                 value[CNT_MISSES] + value[CNT_PREFETCH_FILLS] - value[CNT_TILE_READS] +
                     (stream_errors(eye) ? value[CNT_TILE_READS] : 0),
                 "allocations without a tile read, and streams in error");
    expect_range(eye, frame, CNT_MISSES, value[CNT_MISSES], 0, value[CNT_LOOKUPS],
                 "at most LOOKUPS");
    expect_range(eye, frame, CNT_PREFETCH_FILLS, value[CNT_PREFETCH_FILLS], 0,
                 value[CNT_PF_LOOKUPS], "at most PF_LOOKUPS");
    expect_range(eye, frame, CNT_PF_LATE, value[CNT_PF_LATE], 0,
                 value[CNT_LOOKUPS] - value[CNT_MISSES], "at most LOOKUPS - MISSES");
    expect_range(eye, frame, CNT_LOOKUPS, value[CNT_LOOKUPS],
                 value[CNT_QUADS_OUT] > 0 && lookups_expected(eye, frame) ? 1 : 0,
                 48 * (quads_high + frame_quads), "at most 48 per quad");
    expect_range(eye, frame, CNT_LOOKUP_STALLS, value[CNT_LOOKUP_STALLS], 0, clocks,
                 "at most the core clocks");
    expect_range(eye, frame, CNT_TICKET_WAITS, value[CNT_TICKET_WAITS], 0, clocks,
                 "at most the core clocks");
    expect_range(eye, frame, CNT_PF_RETRIES, value[CNT_PF_RETRIES], 0,
                 value[CNT_PF_LOOKUPS] - value[CNT_PREFETCH_FILLS] + RETRY_SKEW +
                     (soft_cleared[eye] ? CLEAR_CARRY : 0),
                 "at most PF_LOOKUPS - PREFETCH_FILLS");
    expect_range(eye, frame, CNT_PF_RETRY_LOST, value[CNT_PF_RETRY_LOST], 0,
                 value[CNT_PF_LOOKUPS] - value[CNT_PREFETCH_FILLS] - value[CNT_PF_RETRIES] +
                     RETRY_SKEW + (soft_cleared[eye] ? CLEAR_CARRY : 0),
                 "at most PF_LOOKUPS - PREFETCH_FILLS - PF_RETRIES");
    check_prefetch_relations(eye, frame, value, "at the end of the frame");
    for (int k = COUNTERS; k < ALL_COUNTERS; k++)
      expect_range(eye, frame, k, value[k], 0, 0, "unlisted counter");

    // PREFETCH.LEAD 0 stops the walk for the whole frame
    if (prefetch_stopped(eye)) begin
      foreach (PREFETCH_COUNTERS[i])
        expect_range(eye, frame, PREFETCH_COUNTERS[i], value[PREFETCH_COUNTERS[i]], 0, 0,
                     "PREFETCH.LEAD 0");
    end

    // Error interrupts since the last comparison
    if ((new_failed[CLIENT_TILE] > 0 && !aborted) || irq_bits[IRQ_TILE_ERR])
      if ((new_failed[CLIENT_TILE] > 0) != irq_bits[IRQ_TILE_ERR])
        tb_error($sformatf("eye %0d frame %0d: %0d failed tile reads, TILE_ERR %0b", eye, frame,
                           new_failed[CLIENT_TILE], irq_bits[IRQ_TILE_ERR]));
    if (new_failed[CLIENT_HEADER] > 0 && !irq_bits[IRQ_HDR_ERR])
      tb_error($sformatf("eye %0d frame %0d: %0d failed header reads without HDR_ERR", eye, frame,
                         new_failed[CLIENT_HEADER]));
    if (irq_bits[IRQ_HDR_ERR] && new_failed[CLIENT_HEADER] == 0 && !any_bad_header(eye))
      tb_error($sformatf("eye %0d frame %0d: HDR_ERR without a header error", eye, frame));
    if (new_failed[CLIENT_MESH] > 0 && !irq_bits[IRQ_MESH_ERR] && !aborted)
      tb_error($sformatf("eye %0d frame %0d: failed mesh reads without MESH_ERR", eye, frame));
    if (irq_bits[IRQ_MESH_ERR] && new_failed[CLIENT_MESH] == 0)
      tb_error($sformatf("eye %0d frame %0d: MESH_ERR without a failed mesh read", eye, frame));
    if (new_failed[CLIENT_LAYER] > 0 && !irq_bits[IRQ_LAYER_ERR] && !aborted)
      tb_error($sformatf("eye %0d frame %0d: failed layer reads without LAYER_ERR", eye, frame));
    if (irq_bits[IRQ_LAYER_ERR] && new_failed[CLIENT_LAYER] == 0)
      tb_error($sformatf("eye %0d frame %0d: LAYER_ERR without a failed layer read", eye, frame));
    if (irq_bits[IRQ_POSE_OVERRUN])
      tb_error($sformatf("eye %0d frame %0d: POSE_OVERRUN", eye, frame));
  endfunction

  task automatic read_all_counters(int eye, output longint value[ALL_COUNTERS], output bit ok);
    bit [31:0] data;
    for (int position = 0; position < ALL_COUNTERS; position++) begin
      int k = counter_at(position);
      reg_read(eye_base(eye) + EYE_COUNTER0 + 16'(4 * k), data, ok);
      if (!ok) return;
      value[k] = longint'(data);
    end
  endtask

  task automatic counter_service();
    bit ok;
    for (int frame = 0; frame < tb_case.frames; frame++) begin
      bit done = 1'b0;
      int my_epoch;
      do
      @(posedge clk);
      while (!(programmed && disp_running && disp_frame >= frame &&
               (disp_frame > frame || active_line() >= tb_case.vact - 12)));
      my_epoch = epoch;

      while (!done && epoch == my_epoch && disp_running && disp_frame == frame) begin
        longint start_ps;
        longint value[EYES][ALL_COUNTERS];
        bit [31:0] status[EYES];
        @(posedge clk);
        if (!pa_tb_mem_pkg::mem_quiet(0, QUIET_CLOCKS * P) ||
            !pa_tb_mem_pkg::mem_quiet(1, QUIET_CLOCKS * P))
          continue;
        bus_acquire(OWNER_COUNTERS);
        start_ps = now_ps();
        ok = 1'b1;
        for (int e = 0; e < EYES && ok; e++) begin
          read_all_counters(e, value[e], ok);
          if (ok) reg_read(eye_base(e) + EYE_IRQ_STATUS, status[e], ok);
        end
        bus_release(OWNER_COUNTERS);
        if (!ok) break;
        if (pa_tb_mem_pkg::mem_busy_ps[0] >= start_ps || pa_tb_mem_pkg::mem_busy_ps[1] >= start_ps)
          continue;
        done = 1'b1;
        for (int e = 0; e < EYES; e++) begin
          compare_counters(e, frame, value[e], irq_seen[e] | status[e][7:0]);
          irq_seen[e] = '0;
        end
        tb_note($sformatf("counters compared at the end of frame %0d", frame));

        if (clear_test && frame == 0) clear_and_check(ok);
      end
      if (!done && epoch == my_epoch && !reset_frame.exists(frame) && !restart_frame.exists(frame))
        tb_error($sformatf("no idle point for the counter comparison at the end of frame %0d", frame
                 ));
    end
  endtask

  // Quads and fallback pixels of a frame are complete in the blanking lines
  // of the next one, before its first slice latch lets a quad through
  task automatic blank_service();
    bit ok;
    for (int frame = 0; frame < tb_case.frames; frame++) begin
      int my_epoch;
      bit [31:0] data;
      do
      @(posedge clk);
      while (!(programmed && disp_running && disp_frame >= frame + 1 && disp_line >= 4));
      my_epoch = epoch;
      if (disp_frame == frame + 1 && disp_line < tb_case.blank_lines() - 6 &&
          !reset_frame.exists(frame)) begin
        bus_acquire(OWNER_BLANK);
        for (int e = 0; e < EYES && epoch == my_epoch; e++) begin
          pa_tb_outcome outcome = frame_outcome(e, frame, frame);
          longint value[3];
          reg_read(eye_base(e) + EYE_COUNTER0 + 16'(4 * CNT_QUADS_OUT), data, ok);
          value[0] = longint'(data);
          if (ok) reg_read(eye_base(e) + EYE_COUNTER0 + 16'(4 * CNT_UNDERFLOW_PIXELS), data, ok);
          value[1] = longint'(data);
          if (ok) reg_read(eye_base(e) + EYE_COUNTER0 + 16'(4 * CNT_UNDERFLOWS), data, ok);
          value[2] = longint'(data);
          if (!ok) break;
          expect_range(e, frame, CNT_QUADS_OUT, value[0], outcome.quads_low, outcome.quads_high,
                       "quads of the frames, in the next blanking");
          if (outcome.pixels_known)
            expect_range(e, frame, CNT_UNDERFLOW_PIXELS, value[1], outcome.pixels, outcome.pixels,
                         "fallback quads at the panel, in the next blanking");
          expect_range(e, frame, CNT_UNDERFLOWS, value[2], outcome.underflows_low,
                       outcome.underflows_high, "underflow frames, in the next blanking");
        end
        bus_release(OWNER_BLANK);
      end
      blank_checked = frame + 1;
    end
  endtask

  // CNT_CLEAR while the memories are idle between frames: every counter must
  // read zero. Quads of the frame can still enter the output FIFO, so the
  // clear carries the quads not yet counted, read just before it, give or
  // take the CLEAR_RACE_QUADS written between that read and the clear, and
  // QUADS_OUT may count one quad per clock of the read-back.
  localparam int CLEAR_RACE_QUADS = 5;

  // Counters of the lookup and the prefetch walk keep counting the last
  // quads of the frame after the clear, at most two events per clock
  function automatic bit counts_while_idle(int index);
    return index == CNT_LOOKUPS || index == CNT_MISSES || index == CNT_PREFETCH_FILLS ||
        index == CNT_LOOKUP_STALLS || index == CNT_TICKET_WAITS || index == CNT_QUADS_OUT ||
        index >= CNT_PF_LOOKUPS;
  endfunction

  task automatic clear_and_check(output bit ok);
    bit [31:0] quads;
    bit [31:0] value;
    longint cleared_ps;
    bus_acquire(OWNER_COUNTERS);
    for (int e = 0; e < EYES; e++) begin
      pa_tb_outcome outcome = frame_outcome(e, disp_frame, disp_frame - 1);
      int nonzero = 0;
      reg_read(eye_base(e) + EYE_COUNTER0 + 16'(4 * CNT_QUADS_OUT), quads, ok);
      if (ok) reg_write(eye_base(e) + EYE_CNT_CLEAR, 32'h1, ok);
      if (!ok) break;
      cleared_ps = now_ps();
      soft_cleared[e] = 1'b1;
      restart_counts(e, 1'b0);
      quads_carry_low[e] = outcome.quads_low - longint'(quads) - CLEAR_RACE_QUADS;
      quads_carry_high[e] = outcome.quads_high - longint'(quads);
      counters_cleared[e] = 1'b1;
      for (int k = 0; k < ALL_COUNTERS && ok; k++) begin
        longint limit;
        reg_read(eye_base(e) + EYE_COUNTER0 + 16'(4 * k), value, ok);
        if (!ok) break;
        limit = counts_while_idle(k) ? 2 * ((now_ps() - cleared_ps) / P) : 0;
        if (value != 0) nonzero++;
        if (longint'(value) > limit)
          tb_error($sformatf(
                   "eye %0d %s reads %0d after CNT_CLEAR, at most %0d",
                   e,
                   counter_name_all(k),
                   value,
                   limit
                   ));
      end
      $fwrite(checks_fd[e], "0 CNT_CLEAR %0d counters zero, %0d counting the last quads\n",
              ALL_COUNTERS - nonzero, nonzero);
    end
    bus_release(OWNER_COUNTERS);
  endtask

  // ==========================================================================
  // Debug reads at random intervals
  // ==========================================================================

  // A case line "debug_reads E hdr_cache LOW HIGH" starts a HDR_CACHE read
  // of a random line of eye E every LOW to HIGH core clocks, from the end of
  // programming to the end of the last frame. Each read holds the header
  // lookups, so header prefetches wait on their port. One read in four
  // fetches the sector and the others the line status, whose result fits in
  // DBG_DATA0, to keep the bus time of a read short. A read that outlasts its
  // interval delays the next one, and the checks file of the eye gives the
  // spacing as issued.
  //
  // Each eye takes the bus under an owner of its own, because two services
  // under one owner would interleave their transfers.
  localparam int OWNER_DEBUG_READS = 21;
  localparam int HDR_STATE_INVALID = 0;
  localparam int HDR_STATE_PENDING = 1;
  localparam int HDR_STATE_VALID = 2;
  localparam int HDR_STATE_BAD = 3;

  int debug_reads_states[EYES][4];
  int debug_reads_sectors[EYES];
  int debug_reads_zero[EYES];

  function automatic void check_hdr_status(int eye, int line, bit [31:0] status, int first,
                                           int last);
    int state = int'(status[1:0]);
    int column = int'(status[13:8]);
    int row = int'(status[22:16]);
    int sectors_per_row = (source_width(eye) / 8 + 7) / 8;
    int sector_rows = (source_height(eye) / 8 + 3) / 4;
    longint address = reg_address(eye, 'h018, 5) + 32 * longint'(sectors_per_row * row + column);
    string name = $sformatf("eye %0d frame %0d HDR_CACHE line %0d", eye, first, line);

    debug_reads_states[eye][state]++;
    if (status[31:23] != '0 || status[15:14] != '0 || status[7:3] != '0)
      tb_error($sformatf("%s status has reserved bits set: %h", name, status));
    if (state == HDR_STATE_INVALID) begin
      if (column != 0 || row != 0)
        tb_error($sformatf("%s invalid but names sector (%0d, %0d)", name, column, row));
      return;
    end
    if (column % (HDR_LINES / 4) != line / 4 || column >= sectors_per_row || row >= sector_rows)
      tb_error($sformatf("%s holds sector (%0d, %0d), not one of its set", name, column, row));
    if (state == HDR_STATE_PENDING && !status[2])
      tb_error($sformatf("%s pending without LOCKED: %h", name, status));
    if (state == HDR_STATE_BAD && sector_fail_frames(eye, address, first, last) == 0)
      tb_error($sformatf("%s is bad, but sector %h reads without error", name, address));
  endfunction

  // A line that is not valid reads zero, so any other result must be one of
  // the sectors that the line can hold
  function automatic void check_hdr_sector(int eye, int line, bit [255:0] data, int first);
    int sets = HDR_LINES / 4;
    int sectors_per_row = (source_width(eye) / 8 + 7) / 8;
    int sector_rows = (source_height(eye) / 8 + 3) / 4;
    longint hdr = reg_address(eye, 'h018, 5);
    if (data == '0) begin
      debug_reads_zero[eye]++;
      return;
    end
    for (int column = line / 4; column < sectors_per_row; column += sets) begin
      for (int row = 0; row < sector_rows; row++) begin
        longint address = hdr + 32 * longint'(sectors_per_row * row + column);
        if (data == pa_tb_mem_pkg::mem_word(eye, address)) begin
          debug_reads_sectors[eye]++;
          return;
        end
      end
    end
    tb_error($sformatf(
             "eye %0d frame %0d HDR_CACHE line %0d returns %h, which is no sector of its set",
             eye,
             first,
             line,
             data[63:0]
             ));
  endfunction

  // The bus is left to the other eye while the read completes. Returns the
  // time of the START write.
  task automatic hdr_debug_read(int eye, int line, bit status, output bit [255:0] data,
                                output bit err, output longint start_ps, output bit ok);
    bit [15:0] base = eye_base(eye);
    bit [31:0] ctrl;
    bit [31:0] word;
    int waited = 0;
    data = '0;
    err = 1'b0;
    start_ps = 0;

    while (timed_hold.or() != 0) @(posedge clk);
    bus_acquire(OWNER_DEBUG_READS + eye);
    reg_write(base + EYE_DBG_ADDR_LO, 32'(line) | (status ? 32'h80 : 32'h0), ok);
    if (ok) reg_write(base + EYE_DBG_CTRL, 32'h1 | (32'(DBG_HDR_CACHE) << 4), ok);
    start_ps = now_ps();
    bus_release(OWNER_DEBUG_READS + eye);
    wait_clocks(2);

    while (timed_hold.or() != 0) @(posedge clk);
    bus_acquire(OWNER_DEBUG_READS + eye);
    while (ok) begin
      reg_read(base + EYE_DBG_CTRL, ctrl, ok);
      waited += 2;
      if (!ok || (!ctrl[8] && ctrl[9])) break;
      if (waited > DEBUG_TIMEOUT_CLOCKS) begin
        tb_error($sformatf(
                 "eye %0d HDR_CACHE read of line %0d never completed, DBG_CTRL %h", eye, line, ctrl
                 ));
        ok = 1'b0;
      end
    end
    if (ok) begin
      if (int'(ctrl[5:4]) != DBG_HDR_CACHE)
        tb_error($sformatf(
                 "eye %0d DBG_CTRL target reads %0d, expected %0d", eye, ctrl[5:4], DBG_HDR_CACHE));
      err = ctrl[10];
    end
    for (int k = 0; k < (status ? 1 : 8) && ok; k++) begin
      reg_read(base + EYE_DBG_DATA0 + 16'(4 * k), word, ok);
      data[32*k+:32] = word;
    end
    bus_release(OWNER_DEBUG_READS + eye);
  endtask

  task automatic debug_reads_service(int eye);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    pa_tb_rng draw = new(seed * 29 + longint'(eye) + 3);
    longint next_ps;
    longint last_start_ps = -1;
    longint gap_sum = 0;
    longint gap_min = 0;
    longint gap_max = 0;
    int gaps = 0;
    int reads = 0;
    bit ok;
    if (cfg.debug_reads_target == "") return;
    wait (programmed);
    if (checks_on)
      tb_error($sformatf("debug_reads on eye %0d share the debug window with the debug checks",
                         eye));
    next_ps = now_ps();

    while (!test_done && disp_frame < tb_case.frames) begin
      int line = int'(draw.range(0, HDR_LINES - 1));
      bit status = draw.range(0, 3) != 0;
      int first = disp_frame < 0 ? 0 : disp_frame;
      longint start_ps;
      bit [255:0] data;
      bit err;

      while (now_ps() < next_ps) @(posedge clk);
      next_ps = now_ps() + draw.range(cfg.debug_reads_low, cfg.debug_reads_high) * P;
      hdr_debug_read(eye, line, status, data, err, start_ps, ok);
      if (!ok) begin
        wait (programmed);
        next_ps = now_ps();
        last_start_ps = -1;
        continue;
      end

      // Start-to-start spacing as issued on the bus
      if (last_start_ps >= 0) begin
        longint gap = (start_ps - last_start_ps) / P;
        gap_sum += gap;
        gap_min = gaps == 0 || gap < gap_min ? gap : gap_min;
        gap_max = gap > gap_max ? gap : gap_max;
        gaps++;
      end
      last_start_ps = start_ps;

      reads++;
      if (err) tb_error($sformatf("eye %0d HDR_CACHE read of line %0d set ERR", eye, line));
      if (status) check_hdr_status(eye, line, data[31:0], first, disp_frame < 0 ? 0 : disp_frame);
      else check_hdr_sector(eye, line, data, first);
    end

    $fwrite(checks_fd[eye],
            "debug_reads hdr_cache %0d reads %0d to %0d clocks apart, mean %0d, lines invalid %0d pending %0d valid %0d bad %0d, sectors %0d zero %0d\n",
            reads, gap_min, gap_max, gaps > 0 ? gap_sum / gaps : 0, debug_reads_states[eye][0],
            debug_reads_states[eye][1], debug_reads_states[eye][2], debug_reads_states[eye][3],
            debug_reads_sectors[eye], debug_reads_zero[eye]);
    tb_note($sformatf(
            "eye %0d: %0d HDR_CACHE reads, mean %0d clocks apart, %0d lines valid, %0d sectors returned",
            eye,
            reads,
            gaps > 0 ? gap_sum / gaps : 0,
            debug_reads_states[eye][HDR_STATE_VALID],
            debug_reads_sectors[eye]
            ));
    if (debug_reads_states[eye][HDR_STATE_VALID] == 0 || debug_reads_sectors[eye] == 0)
      tb_error($sformatf(
               "eye %0d: %0d HDR_CACHE reads found no valid line or returned no sector", eye, reads));
  endtask

  initial begin
    wait (case_loaded);
    fork
      debug_reads_service(0);
      debug_reads_service(1);
    join_none
  end

  // ==========================================================================
  // Start
  // ==========================================================================

  initial begin
    wait (case_loaded);
    rng = new(seed * 13 + 7);
    for (int e = 0; e < EYES; e++) begin
      slices_fd[e]   = $fopen($sformatf("%s/eye%0d_slices.txt", out_dir, e), "w");
      counters_fd[e] = $fopen($sformatf("%s/eye%0d_counters.txt", out_dir, e), "w");
      commits_fd[e]  = $fopen($sformatf("%s/eye%0d_commits.txt", out_dir, e), "w");
      checks_fd[e]   = $fopen($sformatf("%s/eye%0d_checks.txt", out_dir, e), "w");
      restart_counts(e, 1'b1);
      irq_seen[e] = '0;
      if (slices_fd[e] == 0 || counters_fd[e] == 0 || commits_fd[e] == 0)
        tb_error($sformatf("cannot open result files in %s", out_dir));
    end
    fork
      core_reset_service();
      disp_reset_service();
      isr(0);
      isr(1);
      enable_service(0);
      enable_service(1);
      probe_service(0);
      probe_service(1);
      pose_writer(0);
      pose_writer(1);
      toggle_service(0);
      toggle_service(1);
      shadow_writer(0);
      shadow_writer(1);
      frame_service();
      restart_service();
      restart_at_service();
      dbg_start_service(0);
      dbg_start_service(1);
    join_none
    checks_on = name_starts(case_name(), "counters_") || name_starts(case_name(), "err_") ||
        name_starts(case_name(), "soak_") || name_starts(case_name(), "resetl_") ||
        name_starts(case_name(), "layer_") || name_starts(case_name(), "restart_") ||
        name_starts(case_name(), "source_") || name_starts(case_name(), "address_") ||
        name_starts(case_name(), "axi_") || name_starts(case_name(), "prefetch_") ||
        name_starts(case_name(), "irq_") || name_starts(case_name(), "random_");
    clear_test = name_starts(case_name(), "counters_");
    if (checks_on) begin
      tb_note("counter, interrupt and debug checks enabled");
      fork
        header_service(0);
        header_service(1);
        counter_service();
        debug_service();
        blank_service();
      join_none
    end
  end

  final begin
    for (int e = 0; e < EYES; e++) begin
      if (slices_fd[e] != 0) $fclose(slices_fd[e]);
      if (counters_fd[e] != 0) $fclose(counters_fd[e]);
      if (commits_fd[e] != 0) $fclose(commits_fd[e]);
      if (checks_fd[e] != 0) $fclose(checks_fd[e]);
    end
  end

endmodule
