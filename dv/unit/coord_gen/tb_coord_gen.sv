// ============================================================================
// tb_coord_gen.sv : coordinate generator against a double-precision model
// ============================================================================

module tb_coord_gen;
  import pa_pkg::*;

  // ==========================================================================
  // Clock, reset and harness
  // ==========================================================================
  localparam int unsigned MaxSlices = 128;
  localparam real Ambiguity = 1.0 / 1073741824.0;
  localparam longint unsigned WatchdogCycles = 64'd4_000_000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  pa_frame_if frame_if ();
  pa_mesh_if mesh_if ();
  pa_quad_if quad_if ();

  eye_cfg_t        cfg;
  disp_cfg_t       disp;
  pose_t     [1:0] pose;

  pa_coord_gen dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (frame_if),
      .cfg     (cfg),
      .disp    (disp),
      .pose    (pose),
      .mesh    (mesh_if),
      .quad_out(quad_if)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  mesh_vert_t  verts          [MESH_VERTS] [MESH_VERTS];
  homography_t slice_hom      [ MaxSlices];
  int          num_slices;
  int          ready_percent;
  int          hold_max = 0;
  int          hold_left = 0;
  int          rows_mode;
  int          latch_percent;
  int          check_stride;
  bit          latch_enable;
  bit          expect_silence;
  longint      cycle;

  longint      quads_seen;
  longint      quads_expected;
  int          exp_line;
  int          exp_qx;
  longint      first_cycle;
  longint      last_cycle;
  real         frame_rate;

  longint      coords_checked;
  longint      pixels_checked;
  longint      oor_pixels;
  longint      skipped;
  longint      errors;

  // ==========================================================================
  // Behavioural mesh row buffer
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (mesh_if.coord_rd_en) begin
      mesh_if.coord_rd_top    <= verts[mesh_if.coord_rd_row][mesh_if.coord_rd_col];
      mesh_if.coord_rd_bottom <= verts[mesh_if.coord_rd_row+1][mesh_if.coord_rd_col];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame_if.flush) begin
      mesh_if.rows_ready <= (rows_mode == 0) ? MESH_IDX_W'(MESH_CELLS) : '0;
    end else if (rows_mode != 0 && mesh_if.rows_ready < MESH_IDX_W'(MESH_CELLS)
                 && 32'(mesh_if.rows_ready) < 32'(mesh_if.coord_release) + 3
                 && ($urandom % 100) < 20) begin
      mesh_if.rows_ready <= mesh_if.rows_ready + 1'b1;
    end
  end

  assign mesh_if.scan_rd_en  = 1'b0;
  assign mesh_if.scan_rd_row = '0;
  assign mesh_if.scan_rd_col = '0;

  // ==========================================================================
  // Pose latch model
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || frame_if.flush) begin
      frame_if.slices_latched <= '0;
    end else if (latch_enable && 32'(frame_if.slices_latched) < num_slices
                 && (frame_if.slices_latched < 2
                     || frame_if.coord_slice >= frame_if.slices_latched - 1'b1)
                 && ($urandom % 100) < latch_percent) begin
      pose[frame_if.slices_latched[0]].hom <= slice_hom[frame_if.slices_latched];
      pose[frame_if.slices_latched[0]].tag <= 16'(frame_if.slices_latched);
      frame_if.slices_latched <= frame_if.slices_latched + 1'b1;
    end
  end

  // ==========================================================================
  // Output ready and cycle count
  // ==========================================================================
  // Holds draw no random numbers while hold_max is 0, so that the other
  // frames keep their stimulus.
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (hold_left != 0) begin
      quad_if.ready <= 1'b0;
      hold_left     <= hold_left - 1;
    end else if (hold_max != 0 && ($urandom % 100) < 2) begin
      quad_if.ready <= 1'b0;
      hold_left     <= int'($urandom % hold_max) + 1;
    end else begin
      quad_if.ready <= ($urandom % 100) < ready_percent;
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic longint mesh_numerator(int x, int y, int ca);
    int cw = int'(cfg.cell_w);
    int ch = int'(cfg.cell_h);
    int cj = x / cw;
    int ci = y / ch;
    int u = x - cw * cj;
    int v = y - ch * ci;
    longint o00 = longint'($signed(verts[ci][cj][ca*16+:16]));
    longint o10 = longint'($signed(verts[ci][cj+1][ca*16+:16]));
    longint o01 = longint'($signed(verts[ci+1][cj][ca*16+:16]));
    longint o11 = longint'($signed(verts[ci+1][cj+1][ca*16+:16]));
    return longint'((cw - u) * (ch - v)) * o00 + longint'(u * (ch - v)) * o10
         + longint'((cw - u) * v) * o01 + longint'(u * v) * o11;
  endfunction

  task automatic check_quad(quad_coord_t q);
    homography_t h;
    int          y;
    bit          checked;

    y = int'(q.line);
    if (q.frame != frame_if.frame || 32'(q.line) != exp_line || 32'(q.qx) != exp_qx
        || q.sof != (exp_line == 0 && exp_qx == 0)
        || q.eol != (exp_qx == int'(disp.hact) - 1)) begin
      $display(
          "ERROR order: got line %0d qx %0d sof %0b eol %0b frame %0d, expected line %0d qx %0d",
          q.line, q.qx, q.sof, q.eol, q.frame, exp_line, exp_qx);
      errors++;
    end
    exp_qx++;
    if (exp_qx == int'(disp.hact)) begin
      exp_qx = 0;
      exp_line++;
    end

    if ((y % check_stride) != 0) begin
      return;
    end
    h = slice_hom[y/32];
    for (int k = 0; k < QUAD_PIX; k++) begin
      int     x;
      longint big_x;
      longint big_y;
      longint big_w;
      bit     exp_oor;
      bit     ambiguous;
      longint expect_s  [NUM_CH][2];

      x = 4 * int'(q.qx) + k;
      big_x = longint'(h.a) * x + longint'(h.b) * y + longint'(h.c);
      big_y = longint'(h.d) * x + longint'(h.e) * y + longint'(h.f);
      big_w = (longint'(h.i) <<< 16) + longint'(h.g) * x + longint'(h.h) * y;
      exp_oor = 1'b0;
      ambiguous = 1'b0;
      if (big_w < (64'sd1 <<< W_MIN_LOG2)) begin
        exp_oor = 1'b1;
      end else begin
        for (int c = 0; c < NUM_CH; c++) begin
          for (int axis = 0; axis < 2; axis++) begin
            real    t;
            real    f;
            longint m;
            m = cfg.mesh_en ? mesh_numerator(x, y, 2 * c + axis) : 0;
            t = (real'(axis == 0 ? big_x : big_y) * 4194304.0) / real'(big_w);
            if (cfg.mesh_en) begin
              t = t + real'(m) / real'(int'(cfg.cell_w) * int'(cfg.cell_h));
            end
            f = $floor(t);
            if (t - f < Ambiguity || f + 1.0 - t < Ambiguity) begin
              ambiguous = 1'b1;
            end
            if (f < -1.0e15) f = -1.0e15;
            if (f > 1.0e15) f = 1.0e15;
            expect_s[c][axis] = longint'(f);
            if (expect_s[c][axis] < COORD_MIN || expect_s[c][axis] >= COORD_LIMIT) begin
              exp_oor = 1'b1;
            end
          end
        end
      end
      if (ambiguous) begin
        skipped++;
        continue;
      end
      pixels_checked++;
      if (q.oor[k] != exp_oor) begin
        if (errors < 20) begin
          $display("ERROR oor: line %0d x %0d got %0b expected %0b (W %0d)", y, x, q.oor[k],
                   exp_oor, big_w);
        end
        errors++;
      end
      if (exp_oor) begin
        oor_pixels++;
        continue;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        longint got_u;
        longint got_v;
        got_u = longint'(q.coord[k][c].u);
        got_v = longint'(q.coord[k][c].v);
        coords_checked += 2;
        if (got_u != expect_s[c][0] || got_v != expect_s[c][1]) begin
          if (errors < 20) begin
            $display("ERROR coord: line %0d x %0d ch %0d got (%0d, %0d) expected (%0d, %0d)", y, x,
                     c, got_u, got_v, expect_s[c][0], expect_s[c][1]);
          end
          errors++;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && quad_if.valid && quad_if.ready) begin
      if (expect_silence) begin
        $display("ERROR: quad emitted after abort");
        errors++;
      end
      if (quads_seen == 0) begin
        first_cycle = cycle;
        if ($test$plusargs("debug")) begin
          $display("debug n_area %0d n_recip %0d", dut.n_area, dut.n_recip);
        end
      end
      last_cycle = cycle;
      quads_seen++;
      check_quad(quad_if.data);
    end
    if (rst_n && expect_silence && quad_if.valid) begin
      $display("ERROR: valid raised after abort");
      errors++;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real urange(real low, real high);
    return low + (high - low) * urand();
  endfunction

  function automatic coef_t to_fixed(real value, real scale);
    return coef_t'($rtoi(value * scale + (value >= 0.0 ? 0.5 : -0.5)));
  endfunction

  // Source = (A p + t) / w for output p, rolled and scaled about the output
  // center, with w = w0 + gx x + hy y.
  function automatic homography_t envelope_hom(int width, int height, real w0, real persp);
    homography_t h;
    real theta;
    real scale;
    real gx;
    real hy;
    real cx;
    real cy;
    real sx;
    real sy;
    real ca;
    real sa;
    theta = urange(-10.0, 10.0) * 3.14159265358979 / 180.0;
    scale = urange(0.8, 1.3);
    gx = urange(-persp, persp);
    hy = urange(-persp, persp);
    cx = width / 2.0;
    cy = height / 2.0;
    sx = cx + urange(-40.0, 40.0);
    sy = cy + urange(-40.0, 40.0);
    ca = $cos(theta) * scale;
    sa = $sin(theta) * scale;
    h.a = to_fixed(ca * w0, 65536.0);
    h.b = to_fixed(-sa * w0, 65536.0);
    h.c = to_fixed((sx - ca * cx + sa * cy) * w0, 65536.0);
    h.d = to_fixed(sa * w0, 65536.0);
    h.e = to_fixed(ca * w0, 65536.0);
    h.f = to_fixed((sy - sa * cx - ca * cy) * w0, 65536.0);
    h.g = to_fixed(gx, 4294967296.0);
    h.h = to_fixed(hy, 4294967296.0);
    h.i = to_fixed(w0 - gx * cx - hy * cy, 65536.0);
    return h;
  endfunction

  function automatic homography_t wild_hom();
    homography_t h;
    h.a = coef_t'($signed($urandom) >>> 12);
    h.b = coef_t'($signed($urandom) >>> 12);
    h.c = coef_t'($signed($urandom) >>> 2);
    h.d = coef_t'($signed($urandom) >>> 12);
    h.e = coef_t'($signed($urandom) >>> 12);
    h.f = coef_t'($signed($urandom) >>> 2);
    h.g = coef_t'($signed($urandom) >>> 10);
    h.h = coef_t'($signed($urandom) >>> 10);
    h.i = coef_t'(($urandom % 131072) + 1024);
    return h;
  endfunction

  task automatic fill_mesh(int spread, int chroma, bit extreme);
    for (int i = 0; i < MESH_VERTS; i++) begin
      for (int j = 0; j < MESH_VERTS; j++) begin
        for (int axis = 0; axis < 2; axis++) begin
          int common;
          common = int'($urandom % (2 * spread + 1)) - spread;
          for (int c = 0; c < NUM_CH; c++) begin
            int value;
            value = common + int'($urandom % (2 * chroma + 1)) - chroma;
            if (extreme) begin
              value = (($urandom % 2) == 0) ? 32767 : -32768;
              if (($urandom % 4) == 0) value = int'($urandom % 65536) - 32768;
            end
            if (value > 32767) value = 32767;
            if (value < -32768) value = -32768;
            verts[i][j][(2*c+axis)*16+:16] = 16'(value);
          end
        end
      end
    end
  endtask

  task automatic setup_frame(int hact, int vact, bit mesh_en);
    cfg = '0;
    cfg.mesh_en = mesh_en;
    cfg.cell_w = mesh_en ? CELL_W'(hact / 16) : CELL_W'(8);
    cfg.cell_h = mesh_en ? CELL_W'(vact / 64) : CELL_W'(1);
    disp = '0;
    disp.hact = OUT_QX_W'(hact);
    disp.vact = OUT_Y_W'(vact);
    disp.htot = HTOT_W'(hact + 12);
    disp.vtot = VTOT_W'(vact + 28);
    num_slices = (vact + 31) / 32;
  endtask

  task automatic start_frame();
    quads_seen = 0;
    quads_expected = longint'(disp.hact) * longint'(disp.vact);
    exp_line = 0;
    exp_qx = 0;
    @(negedge clk);
    frame_if.frame = frame_if.frame + 1'b1;
    frame_if.flush = 1'b1;
    frame_if.run   = 1'b0;
    frame_if.abort = 1'b0;
    @(negedge clk);
    frame_if.flush = 1'b0;
    frame_if.run   = 1'b1;
    latch_enable   = 1'b1;
  endtask

  task automatic finish_frame(string name);
    longint start;
    start = cycle;
    while (quads_seen < quads_expected) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) begin
        $display("ERROR watchdog: %s stuck after %0d of %0d quads", name, quads_seen,
                 quads_expected);
        $fatal(1, "watchdog");
      end
    end
    repeat (4) @(posedge clk);
    if (!frame_if.coord_done) begin
      $display("ERROR: coord_done low after the last quad of %s", name);
      errors++;
    end
    if (quad_if.valid) begin
      $display("ERROR: extra quad after the frame %s", name);
      errors++;
    end
    frame_rate = real'(quads_seen) / real'(last_cycle - first_cycle + 1);
    $display("frame %-12s %5d x %4d quads %8d rate %0.4f quads/clock", name, 4 * int'(disp.hact),
             int'(disp.vact), quads_seen, frame_rate);
    @(negedge clk);
    frame_if.run = 1'b0;
    latch_enable = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    void'($urandom(32'h5eed_0c01));
    rst_n = 1'b0;
    cycle = 0;
    frame_if.flush = 1'b0;
    frame_if.run = 1'b0;
    frame_if.abort = 1'b0;
    frame_if.frame = '0;
    latch_enable = 1'b0;
    expect_silence = 1'b0;
    ready_percent = 100;
    latch_percent = 100;
    rows_mode = 0;
    check_stride = 1;
    num_slices = 0;
    coords_checked = 0;
    pixels_checked = 0;
    oor_pixels = 0;
    skipped = 0;
    errors = 0;
    quads_seen = 0;
    first_cycle = 0;
    last_cycle = 0;
    setup_frame(8, 32, 1'b0);
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // Full rate at 768 x 768 with a mesh
    setup_frame(192, 768, 1'b1);
    fill_mesh(2000, 300, 1'b0);
    for (int s = 0; s < num_slices; s++) slice_hom[s] = envelope_hom(768, 768, 1.0, 2.0e-5);
    check_stride = 3;
    start_frame();
    finish_frame("768-rate");
    if (frame_rate < 1.0) begin
      $display("ERROR: 768-rate frame at %0.6f quads/clock, below one quad per clock", frame_rate);
      errors++;
    end

    // Narrowest cells with extreme offsets, random ready
    setup_frame(128, 64, 1'b1);
    fill_mesh(0, 0, 1'b1);
    for (int s = 0; s < num_slices; s++) slice_hom[s] = envelope_hom(512, 64, 1.0, 5.0e-5);
    check_stride  = 1;
    ready_percent = 60;
    latch_percent = 5;
    start_frame();
    finish_frame("cw8-extreme");

    // Widest cells, row buffer throttled
    setup_frame(768, 64, 1'b1);
    fill_mesh(4000, 500, 1'b0);
    for (int s = 0; s < num_slices; s++) slice_hom[s] = envelope_hom(3072, 64, 1.0, 1.0e-5);
    ready_percent = 80;
    latch_percent = 30;
    rows_mode = 1;
    start_frame();
    finish_frame("cw48-rows");
    rows_mode = 0;

    // Odd cell width, W near its minimum and below it
    setup_frame(144, 192, 1'b1);
    fill_mesh(1500, 200, 1'b0);
    for (int s = 0; s < num_slices; s++) begin
      slice_hom[s]   = envelope_hom(576, 192, 1.0 / 16.0, 0.0);
      slice_hom[s].i = coef_t'(4096 + 40);
      slice_hom[s].g = coef_t'(-($urandom % 1200));
      slice_hom[s].h = coef_t'(-($urandom % 1200));
    end
    ready_percent = 100;
    latch_percent = 100;
    start_frame();
    finish_frame("cw9-wmin");

    // Mesh disabled, small odd shape
    setup_frame(5, 37, 1'b0);
    for (int s = 0; s < num_slices; s++) slice_hom[s] = envelope_hom(20, 37, 1.0, 1.0e-3);
    ready_percent = 50;
    start_frame();
    finish_frame("20x37-nomesh");

    // Wide coefficient range, mostly out of range
    setup_frame(128, 128, 1'b1);
    fill_mesh(8000, 2000, 1'b0);
    check_stride = 1;
    for (int s = 0; s < num_slices; s++) slice_hom[s] = wild_hom();
    ready_percent = 70;
    start_frame();
    finish_frame("wild");

    // Abort in mid-frame, then a clean frame
    setup_frame(128, 128, 1'b1);
    fill_mesh(2000, 300, 1'b0);
    for (int s = 0; s < num_slices; s++) slice_hom[s] = envelope_hom(512, 128, 1.0, 2.0e-5);
    ready_percent = 60;
    start_frame();
    while (quads_seen < 1500) @(posedge clk);
    @(negedge clk);
    frame_if.abort = 1'b1;
    expect_silence = 1'b1;
    repeat (200) @(posedge clk);
    @(negedge clk);
    frame_if.run = 1'b0;
    latch_enable = 1'b0;
    repeat (20) @(posedge clk);
    @(negedge clk);
    expect_silence = 1'b0;
    $display("abort after %0d quads, nothing emitted for 220 clocks", quads_seen);
    start_frame();
    finish_frame("after-abort");

    // Narrowest cells with the output held in long stretches
    setup_frame(128, 128, 1'b1);
    fill_mesh(2000, 300, 1'b0);
    for (int s = 0; s < num_slices; s++) slice_hom[s] = envelope_hom(512, 128, 1.0, 2.0e-5);
    ready_percent = 100;
    latch_percent = 100;
    hold_max      = 400;
    start_frame();
    finish_frame("cw8-held");
    hold_max = 0;

    $display(
        "coordinates checked %0d, pixels checked %0d (out of range %0d), skipped %0d, errors %0d",
        coords_checked, pixels_checked, oor_pixels, skipped, errors);
    if (errors == 0 && coords_checked > 0) begin
      $display("PASS tb_coord_gen");
    end else begin
      $fatal(1, "FAIL tb_coord_gen with %0d errors", errors);
    end
    $finish;
  end

endmodule
