// ============================================================================
// tb_top.sv : Top-level testbench of pa_lsr_top
// ============================================================================

module tb_top;
  import pa_tb_pkg::*;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  logic clk_core;
  logic clk_disp;
  logic rst_core_n;
  logic rst_disp_n;

  localparam int POWER_ON_CORE_CLOCKS = 24;
  localparam int POWER_ON_DISP_CLOCKS = 16;
  localparam int MIN_RESET_CLOCKS = 8;

  initial begin
    clk_core = 1'b0;
    forever begin
      #(CORE_PERIOD_PS / 2);
      clk_core = 1'b1;
      #(CORE_PERIOD_PS - CORE_PERIOD_PS / 2);
      clk_core = 1'b0;
    end
  end

  // The display clock starts at a seed-dependent phase
  initial begin
    longint phase;
    clk_disp = 1'b0;
    wait (case_loaded);
    phase = longint'(seed % 97) * DISP_PERIOD_PS / 97 + 1;
    #(phase);
    forever begin
      #(DISP_PERIOD_PS / 2);
      clk_disp = 1'b1;
      #(DISP_PERIOD_PS - DISP_PERIOD_PS / 2);
      clk_disp = 1'b0;
    end
  end

  initial begin
    rst_core_n = 1'b0;
    rst_disp_n = 1'b0;
    core_reset_clocks = POWER_ON_CORE_CLOCKS;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic         irq_eye0;
  logic         irq_eye1;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 15:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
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
  // Environment
  // ==========================================================================

  pa_tb_cpu u_cpu (
      .clk       (clk_core),
      .rst_core_n(rst_core_n),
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
      .pslverr   (pslverr)
  );

  pa_tb_axi_mem #(
      .EYE(0)
  ) u_mem0 (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .arvalid(m0_arvalid),
      .arready(m0_arready),
      .araddr (m0_araddr),
      .arid   (m0_arid),
      .arlen  (m0_arlen),
      .arsize (m0_arsize),
      .arburst(m0_arburst),
      .arlock (m0_arlock),
      .arcache(m0_arcache),
      .arprot (m0_arprot),
      .arqos  (m0_arqos),
      .rvalid (m0_rvalid),
      .rready (m0_rready),
      .rdata  (m0_rdata),
      .rid    (m0_rid),
      .rresp  (m0_rresp),
      .rlast  (m0_rlast)
  );

  pa_tb_axi_mem #(
      .EYE(1)
  ) u_mem1 (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .arvalid(m1_arvalid),
      .arready(m1_arready),
      .araddr (m1_araddr),
      .arid   (m1_arid),
      .arlen  (m1_arlen),
      .arsize (m1_arsize),
      .arburst(m1_arburst),
      .arlock (m1_arlock),
      .arcache(m1_arcache),
      .arprot (m1_arprot),
      .arqos  (m1_arqos),
      .rvalid (m1_rvalid),
      .rready (m1_rready),
      .rdata  (m1_rdata),
      .rid    (m1_rid),
      .rresp  (m1_rresp),
      .rlast  (m1_rlast)
  );

  logic ref_running;
  logic ref_anchored;
  logic ref_reset;
  logic ref_grace;
  int   ref_frame;
  int   ref_line;
  int   ref_col;

  pa_tb_timing u_timing (
      .clk_disp    (clk_disp),
      .rst_disp_n  (rst_disp_n),
      .rst_core_n  (rst_core_n),
      .pix0_valid  (pix0_valid),
      .pix0_sof    (pix0_sof),
      .pix1_valid  (pix1_valid),
      .pix1_sof    (pix1_sof),
      .ref_running (ref_running),
      .ref_anchored(ref_anchored),
      .ref_reset   (ref_reset),
      .ref_grace   (ref_grace),
      .ref_frame   (ref_frame),
      .ref_line    (ref_line),
      .ref_col     (ref_col)
  );

  pa_tb_panel #(
      .EYE(0)
  ) u_panel0 (
      .clk_disp    (clk_disp),
      .pix_valid   (pix0_valid),
      .pix_data    (pix0_data),
      .pix_sof     (pix0_sof),
      .pix_sol     (pix0_sol),
      .pix_eol     (pix0_eol),
      .ref_running (ref_running),
      .ref_anchored(ref_anchored),
      .ref_reset   (ref_reset),
      .ref_grace   (ref_grace),
      .ref_frame   (ref_frame),
      .ref_line    (ref_line),
      .ref_col     (ref_col)
  );

  pa_tb_panel #(
      .EYE(1)
  ) u_panel1 (
      .clk_disp    (clk_disp),
      .pix_valid   (pix1_valid),
      .pix_data    (pix1_data),
      .pix_sof     (pix1_sof),
      .pix_sol     (pix1_sol),
      .pix_eol     (pix1_eol),
      .ref_running (ref_running),
      .ref_anchored(ref_anchored),
      .ref_reset   (ref_reset),
      .ref_grace   (ref_grace),
      .ref_frame   (ref_frame),
      .ref_line    (ref_line),
      .ref_col     (ref_col)
  );

  // ==========================================================================
  // Read address log
  // ==========================================================================

  // Every accepted read with the display position of its clock, from which
  // the comparison derives the prefetch lead. Before the reference is
  // anchored the position is its estimate, within 64 display clocks.
  int read_log_fd[EYES];

  initial begin
    wait (case_loaded);
    for (int e = 0; e < EYES; e++) begin
      read_log_fd[e] = $fopen($sformatf("%s/eye%0d_reads.txt", out_dir, e), "w");
      if (read_log_fd[e] == 0) tb_error($sformatf("cannot write the read log of eye %0d", e));
    end
  end

  function automatic void log_read(int eye, logic [5:0] id, logic [39:0] address,
                                   logic [7:0] length);
    if (read_log_fd[eye] == 0) return;
    $fwrite(read_log_fd[eye], "%0d %0d %0d %0d %0d %0d %0d %0d\n", now_ps() / 1000, disp_frame,
            disp_running ? active_line() : -100000, disp_col, id, address,
            length + 1, disp_running);
  endfunction

  always @(posedge clk_core) begin
    if (rst_core_n && m0_arvalid && m0_arready) begin
      log_read(0, m0_arid, m0_araddr, m0_arlen);
      check_no_prefetch(0, m0_arid);
    end
    if (rst_core_n && m1_arvalid && m1_arready) begin
      log_read(1, m1_arid, m1_araddr, m1_arlen);
      check_no_prefetch(1, m1_arid);
    end
  end

  // ==========================================================================
  // PREFETCH.LEAD 0
  // ==========================================================================

  // With the walk stopped, tiles and headers are read only for demand
  // lookups, and the first of a frame waits for the latch of slice 0. A read
  // ahead of that display event must come from the prefetcher. Before the
  // reference is anchored its position is known to 64 display clocks.
  localparam int PREFETCH_OFFSET = 'h004;
  localparam int ESTIMATE_CLOCKS = 64;

  function automatic bit prefetch_stopped(int eye);
    pa_tb_eye_cfg cfg = tb_case.eye[eye];
    foreach (cfg.shadow_reg[i]) if (cfg.shadow_reg[i] == PREFETCH_OFFSET) return 1'b0;
    return (cfg.reg_get(PREFETCH_OFFSET, 32'h4) & 32'hF) == 0;
  endfunction

  function automatic void check_no_prefetch(int eye, logic [5:0] id);
    client_e client = client_of_id(int'(id));
    longint position;
    longint limit;
    if (client != CLIENT_TILE && client != CLIENT_HEADER) return;
    if (!disp_running || !prefetch_stopped(eye)) return;
    position = longint'(active_line()) * tb_case.htot + disp_col;
    limit = -longint'(tb_case.lead) - (disp_anchored ? 2 : ESTIMATE_CLOCKS);
    if (active_line() < 0 && position < limit)
      tb_error($sformatf(
               "eye %0d PREFETCH 0: %s read on ID %0d in frame %0d line %0d clock %0d, before the latch of slice 0",
               eye,
               client_name(client),
               id,
               disp_frame,
               active_line(),
               disp_col
               ));
  endfunction

  final begin
    for (int e = 0; e < EYES; e++) if (read_log_fd[e] != 0) $fclose(read_log_fd[e]);
  end

  // ==========================================================================
  // Port rules during core reset
  // ==========================================================================

  logic core_reset_seen;

  initial core_reset_seen = 1'b1;

  always @(posedge clk_core) begin
    if (!core_reset_seen && !rst_core_n && pready) tb_error("pready high during core reset");
    core_reset_seen <= rst_core_n;
  end

  // ==========================================================================
  // Case load, reset schedule, watchdog and end of test
  // ==========================================================================

  longint watchdog_clocks;
  longint core_clocks;

  task automatic apply_reset(pa_tb_event item);
    int clocks = int'(item.length);
    if (clocks < MIN_RESET_CLOCKS) clocks = MIN_RESET_CLOCKS;
    reset_frame[disp_frame] = item.flag ? 1 : 2;
    if (item.flag) begin
      // Display reset, also at least 8 core clocks long
      if (longint'(clocks) * DISP_PERIOD_PS < MIN_RESET_CLOCKS * CORE_PERIOD_PS) clocks++;
      @(posedge clk_disp);
      disp_reset_release_ps = now_ps() + longint'(clocks) * DISP_PERIOD_PS;
      rst_disp_n <= 1'b0;
      tb_note(
          $sformatf(
          "display reset for %0d clocks in frame %0d line %0d", clocks, disp_frame, active_line()));
      repeat (clocks) @(posedge clk_disp);
      rst_disp_n <= 1'b1;
    end else begin
      if (longint'(clocks) * CORE_PERIOD_PS < MIN_RESET_CLOCKS * DISP_PERIOD_PS)
        clocks = int'((MIN_RESET_CLOCKS * DISP_PERIOD_PS) / CORE_PERIOD_PS) + 1;
      @(posedge clk_core);
      core_reset_clocks = clocks;
      rst_core_n <= 1'b0;
      tb_note($sformatf(
              "core reset for %0d clocks in frame %0d line %0d", clocks, disp_frame, active_line()
              ));
      repeat (clocks) @(posedge clk_core);
      rst_core_n <= 1'b1;
    end
  endtask

  initial begin
    string  case_file;
    string  plus_seed;
    longint frame_clocks;
    longint stall_clocks;

    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
    if ($value$plusargs("seed=%s", plus_seed)) seed = longint'(plus_seed.atoi());
    case_file = $sformatf("%s/case.txt", case_dir);
    tb_case   = new();
    if (!tb_case.load(case_file)) begin
      $display("TB FAIL case file %s", case_file);
      $fatal(1, "case file");
    end

    stall_clocks = 0;
    frame_clocks = longint'(tb_case.vtot) * tb_case.htot * DISP_PERIOD_PS / CORE_PERIOD_PS;
    for (int e = 0; e < EYES; e++) begin
      foreach (tb_case.eye[e].stalls[i])
      stall_clocks += tb_case.eye[e].stalls[i].length * 1000 / CORE_PERIOD_PS;
    end
    if (!$value$plusargs("max_clocks=%d", watchdog_clocks))
      watchdog_clocks = (tb_case.frames + 2 + 2 * tb_case.resets.size()) * frame_clocks +
          stall_clocks + 50_000;
    tb_note($sformatf(
            "case %s, %0d frames, seed %0d, watchdog %0d core clocks",
            case_file,
            tb_case.frames,
            seed,
            watchdog_clocks
            ));
    case_loaded = 1'b1;

    // Power-on reset
    fork
      begin
        repeat (POWER_ON_CORE_CLOCKS) @(posedge clk_core);
        rst_core_n <= 1'b1;
      end
      begin
        repeat (POWER_ON_DISP_CLOCKS) @(posedge clk_disp);
        rst_disp_n <= 1'b1;
      end
    join

    foreach (tb_case.resets[i]) begin
      automatic pa_tb_event item = tb_case.resets[i];
      do
      @(posedge clk_disp);
      while (!(disp_running && disp_frame == item.frame && active_line() >= item.line));
      apply_reset(item);
    end
  end

  always @(posedge clk_core) begin
    core_clocks <= core_clocks + 1;
    if (case_loaded && core_clocks == watchdog_clocks) begin
      tb_error($sformatf("watchdog: %0d core clocks without finishing the case", watchdog_clocks));
      finish_test();
    end
  end

  initial core_clocks = 0;

  function automatic void finish_test();
    foreach (tb_case.resets[i]) begin
      if (!reset_frame.exists(tb_case.resets[i].frame))
        tb_error($sformatf("reset in frame %0d never applied", tb_case.resets[i].frame));
    end
    for (int e = 0; e < EYES; e++) begin
      foreach (tb_case.eye[e].stalls[i]) begin
        if (!stall_started.exists(e * 1000 + i))
          tb_error($sformatf(
                   "eye %0d stall in frame %0d never started", e, tb_case.eye[e].stalls[i].frame));
      end
    end
    // A case with EXOKAY answers must have given them to every client it used
    for (int e = 0; e < EYES; e++) begin
      if (tb_case.eye[e].exokay_pct == 0) continue;
      for (int client = 0; client < CLIENTS; client++) begin
        if (pa_tb_mem_pkg::mem_beats[e][client] > 0 && pa_tb_mem_pkg::mem_exokay_beats[e][client] == 0)
          tb_error($sformatf("eye %0d: no %s beat was answered with EXOKAY", e, client_name(client)));
      end
    end
    write_bytes();
    // End a failing run with $finish too, so that the coverage file is written
    if (error_count == 0) begin
      $display("TB PASS");
    end else begin
      $display("TB FAIL %0d errors", error_count);
    end
    $finish;
  endfunction

  function automatic void write_bytes();
    for (int e = 0; e < EYES; e++) begin
      int fd = $fopen($sformatf("%s/eye%0d_bytes.txt", out_dir, e), "w");
      if (fd == 0) begin
        tb_error($sformatf("cannot write byte counts of eye %0d", e));
        continue;
      end
      for (int frame = 0; frame <= disp_frame; frame++) begin
        for (int client = 0; client < CLIENTS; client++) begin
          int key = frame_key(e, frame) * CLIENTS + client;
          $fwrite(fd, "%0d %s %0d\n", frame, client_name(client), bytes_read.exists(key
                  ) ? bytes_read[key] : 0);
        end
      end
      $fclose(fd);
    end
  endfunction

  initial begin
    wait (test_done);
    repeat (16) @(posedge clk_core);
    finish_test();
  end

endmodule
