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

  // A commit this far ahead of the display latch event must be latched
  localparam longint LATCH_MARGIN_PS = 8 * DISP_PERIOD_PS;
  localparam longint P = CORE_PERIOD_PS;
  localparam int STAGE_CLOCKS = 48;
  localparam int GRAB_CLOCKS = 8;
  localparam int ENABLE_SETTLE_CLOCKS = 96;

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
        pending_commit[e] = 1'b0;
      end
    end
    core_seen = rst_core_n;

    for (int e = 0; e < EYES; e++) begin
      if (irq_of(e) && !irq_prev[e]) irq_rise_ps[e] = now_ps();
      irq_prev[e] = irq_of(e);
    end
  end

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

  task automatic bus_acquire(int owner);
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
    reg_read(16'h1004, data, ok);
    reg_read(16'h0FFC, data, ok);
    reg_write(16'h1004, 32'hFFFF_FFFF, ok);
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

  task automatic isr(int eye);
    bit ok;
    bit [31:0] status;
    logic irq_before;
    logic irq_after;
    longint read_ps;
    bit expected;
    forever begin
      @(posedge clk);
      if (!programmed || !rst_core_n || !irq_of(eye)) continue;
      bus_acquire(OWNER_ISR + eye);

      reg_read(eye_base(eye) + EYE_IRQ_STATUS, status, ok);
      read_ps = now_ps();
      irq_before = irq_of(eye);
      @(posedge clk);
      irq_after = irq_of(eye);
      if (!ok) begin
        bus_release(OWNER_ISR + eye);
        continue;
      end

      // irq_eye follows status and enable through one register
      expected = (status & IRQ_ALL) != 0;
      if (irq_before != expected && irq_after != expected)
        tb_error($sformatf("irq_eye%0d is %0b while IRQ_STATUS reads %h", eye, irq_after, status));
      if ((status & ~IRQ_ALL) != 0) tb_error($sformatf("IRQ_STATUS reserved bits set: %h", status));
      if (status != 0) reg_write(eye_base(eye) + EYE_IRQ_STATUS, status, ok);

      if (ok && status[IRQ_SLICE_LATCH]) service_latch(eye, read_ps, ok);
      if (ok && status[IRQ_UNDERFLOW]) begin
        int frame = active_line() < 0 ? disp_frame - 1 : disp_frame;
        underflow_irqs[frame_key(eye, frame)]++;
        tb_note($sformatf("eye %0d UNDERFLOW interrupt in frame %0d", eye, frame));
      end
      if (ok && status[IRQ_FRAME_START] && irq_rise_ps[eye] >= frame_start_time(disp_frame))
        frame_irq_ps[frame_key(eye, disp_frame)] = irq_rise_ps[eye];
      if (ok && (status & 32'h3E) != 0) tb_note($sformatf("eye %0d IRQ_STATUS %h", eye, status));
      bus_release(OWNER_ISR + eye);
    end
  endtask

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

      while (epoch == my_epoch && !pose_done.exists(
          eye * 100000 + index
      )) begin
        if (target < 0 || cfg.poses[index].has_lead)
          target = pose_target(eye, cfg.poses[index], earliest);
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
          if (ok) begin
            pose_done[eye*100000+index] = 1'b1;
            earliest = now_ps() + P;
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
  // Frame service: shadow commits, counters and expectations
  // ==========================================================================

  task automatic read_counters(int frame, output bit ok);
    bit [31:0] value;
    for (int e = 0; e < EYES; e++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        reg_read(eye_base(e) + EYE_COUNTER0 + 16'(4 * k), value, ok);
        if (!ok) return;
        if (counters_cleared[e]) counter_delta[frame_key(e, frame)*32+k] = longint'(value);
        else counter_delta[frame_key(e, frame)*32+k] = longint'(32'(value - counter_last[e][k]));
        counter_last[e][k] = value;
        $fwrite(counters_fd[e], "%0d %s %0d\n", frame, counter_name(k), counter_delta[frame_key(
                e, frame)*32+k]);
      end
      counters_cleared[e] = 1'b0;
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
      "exact", "accuracy": begin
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
    bit ok;
    forever begin
      @(posedge clk);
      if (!programmed || !disp_running) continue;

      if (disp_frame > pending && disp_line >= 2) begin
        int frame = disp_frame;
        bus_acquire(OWNER_FRAME);
        commit_check(frame, ok);
        read_counters(pending, ok);
        bus_release(OWNER_FRAME);
        if (!ok) continue;
        for (int f = pending; f < frame; f++) begin
          for (int e = 0; e < EYES; e++) check_frame(e, f);
        end
        pending = frame;
        if (pending >= tb_case.frames) test_done = 1'b1;
      end
    end
  endtask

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
      if (slices_fd[e] == 0 || counters_fd[e] == 0 || commits_fd[e] == 0)
        tb_error($sformatf("cannot open result files in %s", out_dir));
    end
    fork
      core_reset_service();
      disp_reset_service();
      isr(0);
      isr(1);
      pose_writer(0);
      pose_writer(1);
      toggle_service(0);
      toggle_service(1);
      shadow_writer(0);
      shadow_writer(1);
      frame_service();
    join_none
  end

  final begin
    for (int e = 0; e < EYES; e++) begin
      if (slices_fd[e] != 0) $fclose(slices_fd[e]);
      if (counters_fd[e] != 0) $fclose(counters_fd[e]);
      if (commits_fd[e] != 0) $fclose(commits_fd[e]);
    end
  end

endmodule
