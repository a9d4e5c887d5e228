// ============================================================================
// tb_mesh_fetch.sv : mesh fetch against a behavioural memory
// ============================================================================

module tb_mesh_fetch;
  import pa_pkg::*;

  // ==========================================================================
  // Clock, reset and harness
  // ==========================================================================
  localparam longint unsigned WatchdogCycles = 64'd3_000_000;
  localparam int unsigned BeatBytes = AXI_BEAT_BYTES;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned VertBytes = MESH_VERT_W / 8;
  localparam int unsigned NumTags = MESH_IDS;
  localparam int unsigned RowSlots = 4;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  pa_frame_if frame_if ();
  pa_rd_if rd_if ();
  pa_mesh_if mesh_if ();

  eye_cfg_t  cfg;
  disp_cfg_t disp;
  logic      mesh_err_evt;
  logic      cnt_mesh_beat;

  pa_mesh_fetch dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame_if),
      .cfg          (cfg),
      .disp         (disp),
      .rd           (rd_if),
      .mesh         (mesh_if),
      .mesh_err_evt (mesh_err_evt),
      .cnt_mesh_beat(cnt_mesh_beat)
  );

  assign frame_if.slices_latched = '0;
  assign frame_if.coord_slice    = '0;
  assign frame_if.coord_done     = 1'b0;

  // ==========================================================================
  // Test state
  // ==========================================================================
  longint                      cycle;
  longint                      errors;

  // Memory image and the expected mesh of the current frame
  logic       [AXI_DATA_W-1:0] mem           [longint];
  bit                          err_beat      [longint];
  mesh_vert_t                  verts         [MESH_VERTS] [MESH_VERTS];
  bit                          err_row       [MESH_VERTS];
  bit                          frame_mesh_on;
  longint                      exp_beat      [         $];
  bit                          exp_row_end   [         $];
  int                          exp_index;
  int                          exp_err_rows;

  // Memory model knobs and reads in flight
  typedef struct {
    bit     active;
    longint beat;
    int     beats;
    int     sent;
    longint ready_at;
  } read_t;

  read_t      reads              [NumTags];
  int         req_ready_pct;
  int         beat_pct;
  int         gap_pct;
  int         lat_min;
  int         lat_max;
  bit         drive_beat;
  int         drive_tag;
  int         outstanding;

  // Readers
  int         cons_pct;
  int         scan_pct;
  int         pause_pct;
  int         cons_lines;
  int         cons_rows;
  bit         cons_active;
  bit         cons_restart;
  bit         cons_probe;
  int         cons_row;
  int         cons_line;
  int         cons_col;
  int         pause_left;

  bit         coord_pend;
  mesh_vert_t coord_exp_top;
  mesh_vert_t coord_exp_bottom;
  bit         scan_pend;
  mesh_vert_t scan_exp_top;
  mesh_vert_t scan_exp_bottom;

  // Per-frame counts
  longint     beats_sent;
  longint     beats_counted;
  longint     err_events;
  longint     reads_accepted;
  longint     coord_checks;
  longint     scan_checks;
  longint     quiet_violations;
  int         max_resident;

  // Whole-run counts
  longint     total_coord_checks;
  longint     total_scan_checks;
  longint     total_zero_checks;
  longint     total_beats;
  longint     total_err_events;
  longint     flush_during_write;

  // ==========================================================================
  // Mesh image
  // ==========================================================================
  function automatic logic [7:0] mem_byte(longint addr);
    longint beat = addr >>> 5;
    if (!mem.exists(beat)) begin
      return 8'h00;
    end
    return mem[beat][(addr&31)*8+:8];
  endfunction

  function automatic logic [15:0] mem_half(longint addr);
    return {mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  // Vertex (j, i) is 12 bytes at MESH_BASE + 780 i + 12 j
  task automatic build_image(longint base);
    longint first_beat;
    longint last_beat;
    mem.delete();
    err_beat.delete();
    exp_beat.delete();
    exp_row_end.delete();
    first_beat = base >>> 5;
    last_beat  = (base + MESH_VERTS * MESH_ROW_BYTES - 1) >>> 5;
    for (longint b = first_beat; b <= last_beat; b++) begin
      logic [AXI_DATA_W-1:0] data;
      for (int w = 0; w < AXI_DATA_W / 32; w++) begin
        data[w*32+:32] = $urandom;
      end
      mem[b] = data;
    end
    for (int i = 0; i < MESH_VERTS; i++) begin
      longint row_addr = base + longint'(MESH_ROW_BYTES) * i;
      for (int j = 0; j < MESH_VERTS; j++) begin
        longint a = row_addr + longint'(VertBytes) * j;
        verts[i][j].r_dx = mem_half(a + 0);
        verts[i][j].r_dy = mem_half(a + 2);
        verts[i][j].g_dx = mem_half(a + 4);
        verts[i][j].g_dy = mem_half(a + 6);
        verts[i][j].b_dx = mem_half(a + 8);
        verts[i][j].b_dy = mem_half(a + 10);
      end
      for (longint b = row_addr >>> 5; b <= (row_addr + MESH_ROW_BYTES - 1) >>> 5; b++) begin
        exp_beat.push_back(b);
        exp_row_end.push_back(b == (row_addr + MESH_ROW_BYTES - 1) >>> 5);
      end
      err_row[i] = 1'b0;
    end
    exp_index    = 0;
    exp_err_rows = 0;
  endtask

  // Poison one beat of each chosen row, possibly a beat shared with a
  // neighbour, then derive which rows must read as zero.
  task automatic inject_errors(longint base, int rows[$]);
    foreach (rows[n]) begin
      longint row_addr = base + longint'(MESH_ROW_BYTES) * rows[n];
      longint first = row_addr >>> 5;
      longint last = (row_addr + MESH_ROW_BYTES - 1) >>> 5;
      err_beat[first+($urandom%(last-first+1))] = 1'b1;
    end
    exp_err_rows = 0;
    for (int i = 0; i < MESH_VERTS; i++) begin
      longint row_addr = base + longint'(MESH_ROW_BYTES) * i;
      err_row[i] = 1'b0;
      for (longint b = row_addr >>> 5; b <= (row_addr + MESH_ROW_BYTES - 1) >>> 5; b++) begin
        if (err_beat.exists(b)) begin
          err_row[i] = 1'b1;
        end
      end
      if (err_row[i]) begin
        exp_err_rows++;
      end
    end
  endtask

  function automatic mesh_vert_t expected(int row, int col);
    if (!frame_mesh_on || err_row[row]) begin
      return '0;
    end
    return verts[row][col];
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================
  // Requests are checked against the covering beats of rows 0 to 64 in
  // order. Beats of the two tags interleave in random order.
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_if.req_valid && (frame_if.abort || !frame_if.run || !frame_mesh_on)) begin
        quiet_violations++;
      end
      if (rd_if.req_valid && rd_if.req_ready) begin
        accept_request(longint'(rd_if.req_addr), int'(rd_if.req_len) + 1, int'(rd_if.req_tag));
      end
      if (drive_beat) begin
        beats_sent++;
        total_beats++;
        reads[drive_tag].sent++;
        if (reads[drive_tag].sent == reads[drive_tag].beats) begin
          reads[drive_tag].active = 1'b0;
          outstanding--;
        end else if (($urandom % 100) < gap_pct) begin
          reads[drive_tag].ready_at = cycle + 1 + ($urandom % 6);
        end
      end
    end
  end

  task automatic accept_request(longint addr, int beats, int tag);
    reads_accepted++;
    if (tag >= NumTags || reads[tag].active) begin
      $display("ERROR: request on tag %0d, which is busy or outside the pool", tag);
      errors++;
      return;
    end
    if (addr % BeatBytes != 0 || beats > MAX_ROW_BEATS) begin
      $display("ERROR: request 0x%0h x %0d beats is misaligned or too long", addr, beats);
      errors++;
    end
    if ((addr % PageBytes) + beats * BeatBytes > PageBytes) begin
      $display("ERROR: request 0x%0h x %0d beats crosses 4 KB", addr, beats);
      errors++;
    end
    for (int m = 0; m < beats; m++) begin
      if (exp_index >= exp_beat.size() || exp_beat[exp_index] != (addr >>> 5) + m) begin
        $display("ERROR: request 0x%0h beat %0d is not the next covering beat", addr, m);
        errors++;
        break;
      end
      if (exp_row_end[exp_index] && m != beats - 1) begin
        $display("ERROR: request 0x%0h x %0d beats spans two rows", addr, beats);
        errors++;
      end
      exp_index++;
    end
    reads[tag].active   = 1'b1;
    reads[tag].beat     = addr >>> 5;
    reads[tag].beats    = beats;
    reads[tag].sent     = 0;
    reads[tag].ready_at = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
    outstanding++;
  endtask

  always @(negedge clk) begin
    drive_beat       = 1'b0;
    rd_if.rsp_valid  = 1'b0;
    rd_if.rsp_last   = 1'b0;
    rd_if.rsp_err    = 1'b0;
    rd_if.rsp_tag    = '0;
    rd_if.rsp_data   = '0;
    frame_if.rd_busy = outstanding != 0;
    if (!rst_n) begin
      rd_if.req_ready = 1'b0;
      for (int t = 0; t < NumTags; t++) begin
        reads[t].active = 1'b0;
      end
      outstanding = 0;
    end else begin
      int pick;
      int ready_count;
      rd_if.req_ready = ($urandom % 100) < req_ready_pct;
      ready_count = 0;
      pick = -1;
      for (int t = 0; t < NumTags; t++) begin
        if (reads[t].active && reads[t].ready_at <= cycle) begin
          ready_count++;
          if (pick < 0 || ($urandom % ready_count) == 0) begin
            pick = t;
          end
        end
      end
      if (pick >= 0 && ($urandom % 100) < beat_pct) begin
        longint beat;
        beat            = reads[pick].beat + reads[pick].sent;
        drive_beat      = 1'b1;
        drive_tag       = pick;
        rd_if.rsp_valid = 1'b1;
        rd_if.rsp_tag   = RD_TAG_W'(pick);
        rd_if.rsp_data  = mem.exists(beat) ? mem[beat] : {8{$urandom}};
        rd_if.rsp_last  = reads[pick].sent == reads[pick].beats - 1;
        rd_if.rsp_err   = err_beat.exists(beat);
      end
    end
  end

  // ==========================================================================
  // Readers
  // ==========================================================================
  // The coordinate reader walks cell rows like the generator, with
  // coord_release equal to the row it reads. The scan reader picks any
  // resident row at or above the release.
  always @(negedge clk) begin
    mesh_if.coord_rd_en = 1'b0;
    mesh_if.scan_rd_en  = 1'b0;
    if (!rst_n || cons_restart || frame_if.abort) begin
      cons_row              = 0;
      cons_line             = 0;
      cons_col              = 0;
      pause_left            = 0;
      mesh_if.coord_release = '0;
      mesh_if.coord_rd_row  = '0;
      mesh_if.coord_rd_col  = '0;
      mesh_if.scan_rd_row   = '0;
      mesh_if.scan_rd_col   = '0;
    end
    if (rst_n && cons_probe) begin
      mesh_if.coord_rd_en  = 1'b1;
      mesh_if.coord_rd_row = MESH_IDX_W'(17);
      mesh_if.coord_rd_col = MESH_IDX_W'(5);
    end else if (rst_n && cons_active && !frame_if.abort && !cons_restart) begin
      int ready;
      int span;
      ready = int'(mesh_if.rows_ready);
      mesh_if.coord_release = MESH_IDX_W'((cons_row < cons_rows) ? cons_row : cons_rows - 1);
      if (pause_left > 0) begin
        pause_left--;
      end else if (($urandom % 1000) < pause_pct) begin
        pause_left = 100 + ($urandom % 600);
      end else if (cons_row < cons_rows && cons_row < ready && ($urandom % 100) < cons_pct) begin
        mesh_if.coord_rd_en  = 1'b1;
        mesh_if.coord_rd_row = MESH_IDX_W'(cons_row);
        mesh_if.coord_rd_col = MESH_IDX_W'(cons_col);
        if (cons_col == MESH_CELLS) begin
          cons_col = 0;
          if (cons_line == cons_lines - 1) begin
            cons_line = 0;
            cons_row++;
          end else begin
            cons_line++;
          end
        end else begin
          cons_col++;
        end
      end
      if (ready > int'(mesh_if.coord_release) && ($urandom % 100) < scan_pct) begin
        span = ready - int'(mesh_if.coord_release);
        mesh_if.scan_rd_en = 1'b1;
        mesh_if.scan_rd_row = MESH_IDX_W'(int'(mesh_if.coord_release) + int'($urandom % span));
        mesh_if.scan_rd_col = MESH_IDX_W'($urandom % MESH_VERTS);
      end
    end
  end

  // Returned vertices, one clock after the read
  always @(posedge clk) begin
    if (coord_pend) begin
      if (mesh_if.coord_rd_top !== coord_exp_top || mesh_if.coord_rd_bottom !== coord_exp_bottom) begin
        if (errors < 20) begin
          $display("ERROR: cycle %0d coord read got %h / %h expected %h / %h", cycle,
                   mesh_if.coord_rd_top, mesh_if.coord_rd_bottom, coord_exp_top, coord_exp_bottom);
        end
        errors++;
      end
      coord_checks++;
      total_coord_checks++;
      if (coord_exp_top == '0 || coord_exp_bottom == '0) begin
        total_zero_checks++;
      end
    end
    if (scan_pend) begin
      if (mesh_if.scan_rd_top !== scan_exp_top || mesh_if.scan_rd_bottom !== scan_exp_bottom) begin
        if (errors < 20) begin
          $display("ERROR: cycle %0d scan read got %h / %h expected %h / %h", cycle,
                   mesh_if.scan_rd_top, mesh_if.scan_rd_bottom, scan_exp_top, scan_exp_bottom);
        end
        errors++;
      end
      scan_checks++;
      total_scan_checks++;
    end
    coord_pend = rst_n && mesh_if.coord_rd_en;
    scan_pend  = rst_n && mesh_if.scan_rd_en;
    if (coord_pend) begin
      coord_exp_top    = expected(int'(mesh_if.coord_rd_row), int'(mesh_if.coord_rd_col));
      coord_exp_bottom = expected(int'(mesh_if.coord_rd_row) + 1, int'(mesh_if.coord_rd_col));
    end
    if (scan_pend) begin
      scan_exp_top    = expected(int'(mesh_if.scan_rd_row), int'(mesh_if.scan_rd_col));
      scan_exp_bottom = expected(int'(mesh_if.scan_rd_row) + 1, int'(mesh_if.scan_rd_col));
    end
  end

  // ==========================================================================
  // Counters, residency bound and watchdog
  // ==========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL tb_mesh_fetch: watchdog after %0d cycles", cycle);
    end
    if (rst_n) begin
      if (frame_if.flush && dut.emit_last) begin
        flush_during_write++;
      end
      if (cnt_mesh_beat) begin
        beats_counted++;
      end
      if (mesh_err_evt) begin
        err_events++;
        total_err_events++;
      end
      if (frame_mesh_on && !frame_if.abort && !frame_if.flush
          && int'(mesh_if.rows_ready) + 1 - int'(mesh_if.coord_release) > max_resident) begin
        max_resident = int'(mesh_if.rows_ready) + 1 - int'(mesh_if.coord_release);
      end
    end
  end

  // ==========================================================================
  // Frame sequencing
  // ==========================================================================
  task automatic reset_counts();
    beats_sent       = 0;
    beats_counted    = 0;
    err_events       = 0;
    reads_accepted   = 0;
    coord_checks     = 0;
    scan_checks      = 0;
    quiet_violations = 0;
    max_resident     = 0;
  endtask

  // Flush only once no read is in flight, as the frame controller does.
  // With at_row_end the flush is also placed in the clock that writes the
  // last vertex of a row, if the fill gets there within a bounded wait.
  task automatic start_frame(bit mesh_en, longint base, bit at_row_end = 1'b0);
    while (outstanding != 0) @(posedge clk);
    @(posedge clk);
    for (int n = 0; at_row_end && n < 4000; n++) begin
      if (outstanding == 0 && dut.emit && int'(dut.extract_col) == MESH_CELLS - 1) break;
      @(posedge clk);
    end
    cfg.mesh_en    <= mesh_en;
    cfg.mesh_base  <= AXI_ADDR_W'(base);
    frame_if.flush <= 1'b1;
    frame_if.run   <= 1'b0;
    frame_if.frame <= frame_if.frame + 1'b1;
    frame_mesh_on = mesh_en;
    cons_restart <= 1'b1;
    cons_active  <= 1'b0;
    @(posedge clk);
    reset_counts();
    frame_if.flush <= 1'b0;
    frame_if.abort <= 1'b0;
    frame_if.run   <= 1'b1;
    cons_restart   <= 1'b0;
    cons_active    <= 1'b1;
  endtask

  // A frame whose reader stops early ends at once, while the fill is
  // still writing rows, and only its reads are checked.
  task automatic finish_frame(string name);
    longint start = cycle;
    while (cons_row < cons_rows) @(posedge clk);
    if (cons_rows < MESH_CELLS) begin
      repeat (2) @(posedge clk);
      $display("frame %-14s ends after cell row %0d, coord %6d scan %6d", name, cons_rows - 1,
               coord_checks, scan_checks);
      if (coord_checks != longint'(cons_rows) * cons_lines * MESH_VERTS) begin
        $display("ERROR: %s checked %0d coordinate reads", name, coord_checks);
        errors++;
      end
      frame_if.run <= 1'b0;
      cons_active  <= 1'b0;
      cons_rows = MESH_CELLS;
      return;
    end
    while (outstanding != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    if (frame_mesh_on && exp_index != exp_beat.size()) begin
      $display("ERROR: %s requested %0d of %0d covering beats", name, exp_index, exp_beat.size());
      errors++;
    end
    if (!frame_mesh_on && reads_accepted != 0) begin
      $display("ERROR: %s issued %0d reads with the mesh off", name, reads_accepted);
      errors++;
    end
    if (beats_counted != beats_sent) begin
      $display("ERROR: %s counted %0d beats, memory sent %0d", name, beats_counted, beats_sent);
      errors++;
    end
    if (err_events != exp_err_rows) begin
      $display("ERROR: %s raised %0d mesh errors, expected %0d", name, err_events, exp_err_rows);
      errors++;
    end
    if (int'(mesh_if.rows_ready) != MESH_CELLS) begin
      $display("ERROR: %s ends with rows_ready %0d", name, mesh_if.rows_ready);
      errors++;
    end
    if (coord_checks != longint'(cons_rows) * cons_lines * MESH_VERTS) begin
      $display("ERROR: %s checked %0d coordinate reads", name, coord_checks);
      errors++;
    end
    if (quiet_violations != 0) begin
      $display("ERROR: %s requested %0d times while it had to stay quiet", name, quiet_violations);
      errors++;
    end
    if (frame_mesh_on && max_resident > RowSlots) begin
      $display("ERROR: %s reported %0d resident rows", name, max_resident);
      errors++;
    end
    $display(
        "frame %-14s reads %4d beats %5d err rows %2d coord %6d scan %6d max rows %0d cycles %0d",
        name, reads_accepted, beats_sent, err_events, coord_checks, scan_checks, max_resident,
        cycle - start);
    @(posedge clk);
    frame_if.run <= 1'b0;
    cons_active  <= 1'b0;
    @(posedge clk);
  endtask

  // Abort with reads in flight, let them drain and check that nothing is
  // issued. Keeping run high checks that abort alone stops the requests.
  task automatic abort_frame(string name, int min_reads, bit keep_run);
    int handshakes = 0;
    while (handshakes < min_reads) begin
      @(posedge clk);
      if (rd_if.req_valid && rd_if.req_ready) begin
        handshakes++;
      end
    end
    frame_if.abort <= 1'b1;
    frame_if.run   <= keep_run;
    @(posedge clk);
    $display("abort %-14s after %0d reads with %0d in flight", name, reads_accepted, outstanding);
    while (outstanding != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    if (quiet_violations != 0) begin
      $display("ERROR: %s requested %0d times after the abort", name, quiet_violations);
      errors++;
    end
    if (beats_counted != beats_sent) begin
      $display("ERROR: %s counted %0d beats, memory sent %0d", name, beats_counted, beats_sent);
      errors++;
    end
  endtask

  task automatic set_memory(int ready_pct, int rsp_pct, int gaps, int lmin, int lmax);
    req_ready_pct = ready_pct;
    beat_pct      = rsp_pct;
    gap_pct       = gaps;
    lat_min       = lmin;
    lat_max       = lmax;
  endtask

  task automatic set_readers(int coord, int scan, int pause, int lines);
    cons_pct   = coord;
    scan_pct   = scan;
    pause_pct  = pause;
    cons_lines = lines;
  endtask

  // Bases 32-byte aligned, placed so that rows cross 4 KB boundaries
  function automatic longint random_base();
    longint page = longint'($urandom) & 64'h0fff_ffff;
    return (page << 12) + longint'(($urandom % 128) * 32);
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    longint base;
    int     rows [$];
    int     seed;

    if (!$value$plusargs("tb_seed=%d", seed)) begin
      seed = 32'h3e5f_0a11;
    end
    void'($urandom(seed));
    cycle              = 0;
    errors             = 0;
    outstanding        = 0;
    drive_beat         = 1'b0;
    coord_pend         = 1'b0;
    scan_pend          = 1'b0;
    total_coord_checks = 0;
    total_scan_checks  = 0;
    total_zero_checks  = 0;
    total_beats        = 0;
    total_err_events   = 0;
    flush_during_write = 0;
    frame_mesh_on      = 1'b0;
    cons_active        = 1'b0;
    cons_restart       = 1'b0;
    cons_probe         = 1'b0;
    cfg                = '0;
    disp               = '0;
    disp.hact          = OUT_QX_W'(192);
    disp.vact          = OUT_Y_W'(768);
    frame_if.flush     = 1'b0;
    frame_if.run       = 1'b0;
    frame_if.abort     = 1'b0;
    frame_if.frame     = '0;
    reset_counts();
    set_memory(70, 80, 20, 4, 120);
    set_readers(60, 30, 0, 1);
    cons_rows = MESH_CELLS;
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Fast memory and readers, no errors
    base = random_base();
    build_image(base);
    set_memory(100, 100, 0, 2, 20);
    set_readers(100, 50, 0, 1);
    start_frame(1'b1, base);
    finish_frame("fast");

    // Slow interleaved memory, errors on first, last and middle rows
    base = random_base();
    build_image(base);
    rows = '{0, 23, 40, 41, 64};
    inject_errors(base, rows);
    set_memory(60, 60, 30, 20, 300);
    set_readers(70, 40, 3, 2);
    start_frame(1'b1, base);
    finish_frame("errors-slow");

    // Reader stalls fill the buffer to its four rows
    base = random_base();
    build_image(base);
    rows = '{7, 8, 9};
    inject_errors(base, rows);
    set_memory(90, 90, 10, 2, 60);
    set_readers(40, 80, 8, 3);
    start_frame(1'b1, base);
    finish_frame("reader-stalls");

    // Abort in mid-fetch, then a clean frame on a new mesh
    base = random_base();
    build_image(base);
    rows = '{2, 5};
    inject_errors(base, rows);
    set_memory(80, 70, 20, 30, 250);
    set_readers(50, 30, 0, 1);
    start_frame(1'b1, base);
    abort_frame("mid-fetch", 9, 1'b0);

    base = random_base();
    build_image(base);
    set_memory(80, 80, 15, 5, 150);
    set_readers(80, 40, 1, 1);
    start_frame(1'b1, base);
    finish_frame("after-abort");

    // Abort right after the first request
    base = random_base();
    build_image(base);
    set_memory(100, 50, 40, 60, 200);
    start_frame(1'b1, base);
    abort_frame("first-read", 1, 1'b1);

    // Frame ends while rows are still being written, next frame at once
    base = random_base();
    build_image(base);
    set_memory(100, 100, 0, 2, 6);
    set_readers(100, 0, 0, 1);
    cons_rows = 21;
    start_frame(1'b1, base);
    finish_frame("early-end");

    base = random_base();
    build_image(base);
    set_memory(90, 90, 10, 2, 80);
    set_readers(30, 60, 0, 1);
    start_frame(1'b1, base, 1'b1);
    finish_frame("after-early");

    // Mesh disabled
    base = random_base();
    build_image(base);
    set_readers(90, 60, 0, 1);
    start_frame(1'b0, base);
    finish_frame("mesh-off");

    // Mesh back on, random error rows
    base = random_base();
    build_image(base);
    rows = '{};
    for (int n = 0; n < 6; n++) rows.push_back($urandom % MESH_VERTS);
    inject_errors(base, rows);
    set_memory(75, 85, 25, 3, 200);
    set_readers(85, 50, 2, 2);
    start_frame(1'b1, base);
    finish_frame("errors-random");

    // Reset in mid-fetch, a read in the first clock after it, then a frame
    base = random_base();
    build_image(base);
    set_memory(80, 80, 10, 10, 100);
    start_frame(1'b1, base);
    while (reads_accepted < 12 || outstanding == 0) @(posedge clk);
    rst_n        <= 1'b0;
    frame_if.run <= 1'b0;
    cons_active  <= 1'b0;
    repeat (3) @(posedge clk);
    frame_mesh_on = 1'b0;
    rst_n      <= 1'b1;
    cons_probe <= 1'b1;
    @(posedge clk);
    cons_probe <= 1'b0;
    @(posedge clk);
    if (int'(mesh_if.rows_ready) != MESH_CELLS) begin
      $display("ERROR: rows_ready %0d after reset", mesh_if.rows_ready);
      errors++;
    end
    if (rd_if.req_valid) begin
      $display("ERROR: mesh request after reset");
      errors++;
    end
    $display("reset in mid-fetch, first-clock read returned zero offsets");

    base = random_base();
    build_image(base);
    rows = '{1, 63};
    inject_errors(base, rows);
    set_memory(70, 75, 20, 5, 200);
    set_readers(75, 45, 2, 1);
    start_frame(1'b1, base);
    finish_frame("after-reset");

    $display("vertex checks: coordinate %0d, scan %0d, zero %0d; beats %0d, mesh errors %0d",
             total_coord_checks, total_scan_checks, total_zero_checks, total_beats,
             total_err_events);
    if (flush_during_write == 0) begin
      $display("ERROR: no flush arrived with the last vertex of a row");
      errors++;
    end
    if (errors == 0 && total_coord_checks > 0 && total_scan_checks > 0) begin
      $display("PASS tb_mesh_fetch");
    end else begin
      $fatal(1, "FAIL tb_mesh_fetch with %0d errors", errors);
    end
    $finish;
  end

endmodule
