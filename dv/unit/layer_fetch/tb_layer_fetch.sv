// ============================================================================
// tb_layer_fetch.sv : layer fetch against a memory and raster model
// ============================================================================

module tb_layer_fetch;
  import pa_pkg::*;

  // ==========================================================================
  // Clock, reset and harness
  // ==========================================================================
  localparam longint WatchdogCycles = 4_000_000;
  localparam int UnitQuads = 256;

  logic clk;
  logic rst_n;
  logic err_evt;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  pa_frame_if frame_if ();
  pa_rd_if rd_if ();
  pa_layer_if layer_if ();

  eye_cfg_t  cfg;
  disp_cfg_t disp;

  pa_layer_fetch dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (frame_if),
      .cfg    (cfg),
      .disp   (disp),
      .rd     (rd_if),
      .layers (layer_if),
      .err_evt(err_evt)
  );

  assign frame_if.rd_busy = 1'b0;
  assign frame_if.slices_latched = '0;
  assign frame_if.coord_slice = '0;
  assign frame_if.coord_done = 1'b0;

  longint cycle;
  longint errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Memory contents and error ranges
  // ==========================================================================
  // Every 64-bit word is a hash of its address, so stray bits above each
  // field are exercised as well.
  function automatic logic [63:0] word_at(logic [AXI_ADDR_W-1:0] address);
    logic [63:0] x;
    x = 64'(address) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  typedef struct {
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
  } range_t;

  range_t err_ranges[$];

  function automatic bit beat_fails(logic [AXI_ADDR_W-1:0] address);
    foreach (err_ranges[i]) begin
      if (address >= err_ranges[i].lo && address < err_ranges[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Read engine model
  // ==========================================================================
  // Each read waits its own latency, and beats of different reads
  // interleave in random order. r_share is the percentage of clocks in
  // which the R channel is free for layer beats.
  typedef struct {
    int                    tag;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    sent;
    longint                due;
    bit                    failed;
  } read_t;

  read_t  reads             [$];
  int     lat_min;
  int     lat_max;
  int     r_share;
  int     req_ready_percent;
  bit     abort_seen;
  longint reads_failed;
  longint reads_total;
  int     beat_log          [logic [AXI_ADDR_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_if.req_ready <= 1'b0;
      rd_if.rsp_valid <= 1'b0;
      reads.delete();
    end else begin
      rd_if.rsp_valid <= 1'b0;

      // Request accepted in the previous clock
      if (rd_if.req_valid && rd_if.req_ready) begin
        read_t read;
        read.tag    = int'(rd_if.req_tag);
        read.addr   = rd_if.req_addr;
        read.beats  = int'(rd_if.req_len) + 1;
        read.sent   = 0;
        read.due    = cycle + longint'($urandom_range(lat_max, lat_min));
        read.failed = 1'b0;
        reads.push_back(read);
        reads_total++;
        for (int b = 0; b < read.beats; b++) begin
          automatic logic [AXI_ADDR_W-1:0] beat_address = read.addr + AXI_ADDR_W'(32 * b);
          if (beat_log.exists(beat_address)) beat_log[beat_address]++;
          else beat_log[beat_address] = 1;
        end
      end
      rd_if.req_ready <= ($urandom_range(99, 0) < req_ready_percent);

      // One beat of a random due read
      if ($urandom_range(99, 0) < r_share) begin
        automatic int due[$];
        foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int i = due[$urandom_range(due.size()-1, 0)];
          logic [AXI_ADDR_W-1:0] beat_address;
          beat_address = reads[i].addr + AXI_ADDR_W'(32 * reads[i].sent);
          rd_if.rsp_valid <= 1'b1;
          rd_if.rsp_tag   <= RD_TAG_W'(reads[i].tag);
          for (int k = 0; k < 4; k++) rd_if.rsp_data[64*k+:64] <= word_at(beat_address + 8 * k);
          rd_if.rsp_err <= beat_fails(beat_address);
          if (beat_fails(beat_address)) reads[i].failed = 1'b1;
          reads[i].sent++;
          rd_if.rsp_last <= reads[i].sent == reads[i].beats;
          if (reads[i].sent == reads[i].beats) begin
            if (reads[i].failed && !frame_if.abort && !abort_seen) reads_failed++;
            reads.delete(i);
          end
        end
      end
    end
  end

  longint err_events;

  always @(posedge clk) begin
    if (rst_n && err_evt) err_events++;
  end

  // ==========================================================================
  // Frame setup
  // ==========================================================================
  int hact;
  int vact;
  int clip_w[NUM_LAYERS];
  int clip_h[NUM_LAYERS];

  function automatic void clip();
    for (int l = 0; l < NUM_LAYERS; l++) begin
      int col_end = int'(cfg.layer[l].qx0) + int'(cfg.layer[l].qw);
      int line_end = int'(cfg.layer[l].y0) + int'(cfg.layer[l].h);
      if (col_end > hact) col_end = hact;
      if (line_end > vact) line_end = vact;
      clip_w[l] = (col_end > int'(cfg.layer[l].qx0)) ? col_end - int'(cfg.layer[l].qx0) : 0;
      clip_h[l] = (line_end > int'(cfg.layer[l].y0)) ? line_end - int'(cfg.layer[l].y0) : 0;
      if (!cfg.layer[l].en) begin
        clip_w[l] = 0;
        clip_h[l] = 0;
      end
    end
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] quad_address(int l, int row, int col);
    return cfg.layer[l].base + AXI_ADDR_W'(row) * AXI_ADDR_W'(cfg.layer[l].stride)
        + AXI_ADDR_W'(32 * col);
  endfunction

  // A unit of a row fails when any beat in it fails
  function automatic bit unit_fails(int l, int row, int col);
    int first = (col / UnitQuads) * UnitQuads;
    int last = first + UnitQuads;
    if (last > clip_w[l]) last = clip_w[l];
    for (int c = first; c < last; c++) begin
      if (beat_fails(quad_address(l, row, c))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Compositor model
  // ==========================================================================
  // Walks the raster, takes the quads of every covered layer in one clock
  // as the compositor does, and checks each against memory.
  bit                      cons_active;
  bit                      cons_aborted;
  int                      cons_line;
  int                      cons_q;
  int                      stall_percent;
  bit                      paced;
  int                      tokens;
  int                      token_gain;
  int                      token_cost;
  int                      token_cap;
  logic   [NUM_LAYERS-1:0] cov;
  logic                    all_ok;
  bit                      stall_now;
  longint                  waits;
  longint                  quads_checked;
  longint                  layer_quads;
  longint                  err_quads;
  longint                  failed_total;
  int                      aborted_frames;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      cov[l] = cfg.layer[l].en && cons_q >= int'(cfg.layer[l].qx0)
          && cons_q < int'(cfg.layer[l].qx0) + int'(cfg.layer[l].qw)
          && cons_line >= int'(cfg.layer[l].y0)
          && cons_line < int'(cfg.layer[l].y0) + int'(cfg.layer[l].h);
    end
    all_ok = cons_active && !stall_now && (!paced || tokens >= token_cost)
        && ((layer_if.valid & cov) == cov);
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_if.ready[l] = cons_aborted || (all_ok && cov[l]);
    end
  end

  always @(posedge clk) begin
    if (paced && cons_active) begin
      tokens <= (tokens + token_gain > token_cap) ? token_cap : tokens + token_gain;
    end
    if (cons_active) begin
      if (all_ok) begin
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (cov[l]) begin
            automatic int row = cons_line - int'(cfg.layer[l].y0);
            automatic int col = cons_q - int'(cfg.layer[l].qx0);
            automatic bit expect_err = unit_fails(l, row, col);
            layer_quads++;
            if (expect_err) err_quads++;
            if (layer_if.err[l] != expect_err) begin
              fail($sformatf(
                   "layer %0d row %0d col %0d err %0d, expected %0d",
                   l + 1,
                   row,
                   col,
                   layer_if.err[l],
                   expect_err
                   ));
            end else if (!expect_err) begin
              for (int k = 0; k < QUAD_PIX; k++) begin
                automatic logic [63:0] w = word_at(quad_address(l, row, col) + AXI_ADDR_W'(8 * k));
                rgba_t expect_pixel;
                expect_pixel.r = w[9:0];
                expect_pixel.g = w[25:16];
                expect_pixel.b = w[41:32];
                expect_pixel.a = w[57:48];
                if (layer_if.data[l][k] !== expect_pixel) begin
                  fail($sformatf(
                       "layer %0d row %0d col %0d pixel %0d %h, expected %h",
                       l + 1,
                       row,
                       col,
                       k,
                       layer_if.data[l][k],
                       expect_pixel
                       ));
                end
              end
            end
          end
        end
        quads_checked++;
        if (paced) tokens <= tokens + token_gain - token_cost;
        if (cons_q + 1 == hact) begin
          cons_q <= 0;
          if (cons_line + 1 == vact) cons_active <= 1'b0;
          cons_line <= cons_line + 1;
        end else begin
          cons_q <= cons_q + 1;
        end
      end else if (cons_active && !stall_now && (!paced || tokens >= token_cost)) begin
        waits++;
      end
    end
    stall_now <= ($urandom_range(99, 0) < stall_percent);
  end

  // ==========================================================================
  // Frame sequencing
  // ==========================================================================
  task automatic wait_idle();
    while (reads.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  task automatic run_frame(int abort_after);
    longint start;
    wait_idle();
    clip();
    beat_log.delete();
    reads_failed = 0;
    err_events   = 0;
    abort_seen   = 1'b0;
    @(posedge clk);
    frame_if.flush <= 1'b1;
    @(posedge clk);
    frame_if.flush <= 1'b0;
    frame_if.abort <= 1'b0;
    cons_aborted   <= 1'b0;
    frame_if.run   <= 1'b1;
    repeat (lead) @(posedge clk);
    cons_line   <= 0;
    cons_q      <= 0;
    tokens      <= token_cap;
    cons_active <= 1'b1;
    start = cycle;
    @(posedge clk);
    while (cons_active) begin
      @(posedge clk);
      if (abort_after > 0 && cycle - start >= abort_after) begin
        frame_if.abort <= 1'b1;
        frame_if.run   <= 1'b0;
        cons_active    <= 1'b0;
        cons_aborted   <= 1'b1;
        abort_seen = 1'b1;
        break;
      end
    end
    if (abort_after == 0) begin
      repeat (4) @(posedge clk);
      frame_if.run <= 1'b0;
      if (reads.size() != 0) fail($sformatf("%0d reads in flight at frame end", reads.size()));
      for (int l = 0; l < NUM_LAYERS; l++) begin
        for (int row = 0; row < clip_h[l]; row++) begin
          for (int col = 0; col < clip_w[l]; col++) begin
            logic [AXI_ADDR_W-1:0] a = quad_address(l, row, col);
            if (!beat_log.exists(a)) begin
              fail($sformatf("layer %0d row %0d col %0d never read", l + 1, row, col));
            end else if (beat_log[a] != 1) begin
              fail($sformatf(
                   "layer %0d row %0d col %0d read %0d times", l + 1, row, col, beat_log[a]));
            end else begin
              beat_log.delete(a);
            end
          end
        end
      end
      if (beat_log.size() != 0)
        fail($sformatf("%0d beats read outside the layers", beat_log.size()));
      failed_total += reads_failed;
      if (err_events != reads_failed) begin
        fail($sformatf("%0d error events for %0d failed reads", err_events, reads_failed));
      end
    end else begin
      aborted_frames++;
      wait_idle();
    end
  endtask

  // ==========================================================================
  // Configurations
  // ==========================================================================
  function automatic logic [AXI_ADDR_W-1:0] random_base();
    logic [AXI_ADDR_W-1:0] base;
    base = {$urandom(), $urandom()};
    base[4:0] = '0;
    // Put some rows right below a 4 KB boundary
    if ($urandom_range(1, 0)) base[11:5] = 7'($urandom_range(127, 100));
    return base;
  endfunction

  function automatic void set_layer(int l, bit en, int qx0, int y0, int qw, int h);
    int row_bytes;
    cfg.layer[l].en = en;
    cfg.layer[l].qx0 = OUT_QX_W'(qx0);
    cfg.layer[l].y0 = OUT_Y_W'(y0);
    cfg.layer[l].qw = OUT_QX_W'(qw);
    cfg.layer[l].h = OUT_Y_W'(h);
    cfg.layer[l].base = random_base();
    row_bytes = 32 * (qw + 1 + $urandom_range(8, 0));
    cfg.layer[l].stride = LAYER_STRIDE_W'(row_bytes);
  endfunction

  function automatic void random_layers();
    for (int l = 0; l < NUM_LAYERS; l++) begin
      int kind = $urandom_range(9, 0);
      int qx0 = $urandom_range(hact - 1, 0);
      int y0 = $urandom_range(vact - 1, 0);
      int qw = $urandom_range(hact, 1);
      int h = $urandom_range(vact, 1);
      case (kind)
        0: set_layer(l, 1'b0, qx0, y0, qw, h);
        1: set_layer(l, 1'b1, qx0, y0, 0, h);
        2: set_layer(l, 1'b1, qx0, y0, qw, 0);
        3: set_layer(l, 1'b1, hact + $urandom_range(3, 0), y0, qw, h);
        4: set_layer(l, 1'b1, qx0, vact + $urandom_range(3, 0), qw, h);
        5: set_layer(l, 1'b1, qx0, y0, 1, 1);
        default: set_layer(l, 1'b1, qx0, y0, qw, h);
      endcase
    end
  endfunction

  function automatic void random_errors(int count);
    err_ranges.delete();
    for (int i = 0; i < count; i++) begin
      int l = $urandom_range(NUM_LAYERS - 1, 0);
      range_t r;
      r.lo = quad_address(l, $urandom_range(vact, 0), $urandom_range(hact, 0));
      r.hi = r.lo + AXI_ADDR_W'(32 * $urandom_range(3, 1));
      err_ranges.push_back(r);
    end
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  int full_rate_waits[2];
  int lead;

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    cfg = '0;
    disp = '0;
    frame_if.flush = 1'b0;
    frame_if.run = 1'b0;
    frame_if.abort = 1'b0;
    frame_if.frame = '0;
    cons_active = 1'b0;
    cons_aborted = 1'b0;
    paced = 1'b0;
    stall_percent = 20;
    lat_min = 20;
    lat_max = 200;
    r_share = 100;
    req_ready_percent = 70;
    token_cap = 1;
    token_cost = 1;
    token_gain = 1;
    lead = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Directed placements on a small window
    hact = 16;
    vact = 12;
    disp.hact = OUT_QX_W'(hact);
    disp.vact = OUT_Y_W'(vact);
    set_layer(0, 1'b1, 0, 0, 1, 1);
    set_layer(1, 1'b1, hact - 1, vact - 1, 1, 1);
    set_layer(2, 1'b1, 0, 0, hact, vact);
    err_ranges.delete();
    run_frame(0);
    set_layer(0, 1'b1, hact - 1, 0, 4, vact + 5);
    set_layer(1, 1'b1, 3, 2, 5, 5);
    set_layer(2, 1'b1, 4, 3, 5, 5);
    run_frame(0);
    set_layer(0, 1'b1, 0, 0, 0, 0);
    set_layer(1, 1'b1, hact, 0, 4, 4);
    set_layer(2, 1'b0, 0, 0, hact, vact);
    run_frame(0);
    $display("directed placements: %0d quads checked, %0d errors", quads_checked, errors);

    // Random placements, latency, stalls and read errors
    for (int f = 0; f < 80; f++) begin
      hact = $urandom_range(48, 4);
      vact = $urandom_range(24, 2);
      disp.hact = OUT_QX_W'(hact);
      disp.vact = OUT_Y_W'(vact);
      random_layers();
      random_errors($urandom_range(3, 0));
      lat_min = $urandom_range(40, 1);
      lat_max = lat_min + $urandom_range(300, 0);
      stall_percent = $urandom_range(60, 0);
      r_share = $urandom_range(100, 30);
      run_frame((f % 5 == 4) ? $urandom_range(2000, 10) : 0);
    end
    $display(
        "random frames: %0d quads checked, %0d layer quads (%0d transparent), %0d failed reads, %0d aborts, %0d errors",
        quads_checked, layer_quads, err_quads, failed_total, aborted_frames, errors);

    // Rows wider than one unit, with a failing beat in the middle unit
    hact = 600;
    vact = 3;
    disp.hact = OUT_QX_W'(hact);
    disp.vact = OUT_Y_W'(vact);
    set_layer(0, 1'b1, 0, 0, 600, 3);
    set_layer(1, 1'b1, 40, 1, 520, 2);
    set_layer(2, 1'b0, 0, 0, 0, 0);
    clip();
    err_ranges.delete();
    begin
      range_t r;
      r.lo = quad_address(0, 1, 300);
      r.hi = r.lo + 32;
      err_ranges.push_back(r);
    end
    stall_percent = 10;
    run_frame(0);
    $display("wide rows: %0d errors", errors);

    // Full rate, paced like the display, R channel half taken by tile data
    stall_percent = 0;
    paced = 1'b1;
    r_share = 50;
    lat_min = 48;
    lat_max = 320;
    err_ranges.delete();
    lead = 2000;

    // 768 x 768 window: 192 quads in 269 core clocks, layers 64 quads a line
    hact = 192;
    vact = 48;
    disp.hact = OUT_QX_W'(hact);
    disp.vact = OUT_Y_W'(vact);
    token_gain = 192;
    token_cost = 269;
    token_cap = 269 * 512;
    set_layer(0, 1'b1, 0, 0, 32, vact);
    set_layer(1, 1'b1, 150, 0, 16, vact);
    set_layer(2, 1'b1, 20, 0, 16, vact);
    waits = 0;
    run_frame(0);
    full_rate_waits[0] = int'(waits);

    // Full size line: 768 quads in 1,075 core clocks, layers 256 quads a line
    hact = 768;
    vact = 16;
    disp.hact = OUT_QX_W'(hact);
    disp.vact = OUT_Y_W'(vact);
    token_gain = 768;
    token_cost = 1075;
    token_cap = 1075 * 512;
    set_layer(0, 1'b1, 100, 0, 128, vact);
    set_layer(1, 1'b1, 500, 0, 64, vact);
    set_layer(2, 1'b1, 140, 0, 64, vact);
    waits = 0;
    run_frame(0);
    full_rate_waits[1] = int'(waits);
    $display(
        "full rate, latency 150 ns to 1 us, R channel half busy: %0d waits (window), %0d waits (full-size line)",
        full_rate_waits[0], full_rate_waits[1]);
    if (full_rate_waits[0] != 0 || full_rate_waits[1] != 0) begin
      fail("compositor waited on a layer at full rate");
    end

    if (errors == 0 && quads_checked > 0) $display("PASS %0d quads checked", quads_checked);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
