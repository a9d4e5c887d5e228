// ============================================================================
// tb_layer_fetch.sv : layer fetch against a memory and raster model
// ============================================================================

module tb_layer_fetch;
  import pa_pkg::*;

  // ==========================================================================
  // Clock, reset and harness
  // ==========================================================================
  localparam longint WatchdogCycles = 8_000_000;
  localparam int UnitQuads = 256;
  localparam int ReadsMax = 16;
  localparam int PageBytes = 4096;

  // 150 ns and 1 us at 320 MHz
  localparam int LatencyMin = 48;
  localparam int LatencyMax = 320;

  // Width classes of a visible row: 1, 2-4, 5-15, 16, 17-255, 256, 257-767, 768
  localparam int WidthClasses = 8;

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
  // Each read waits its own latency. The reads of one tag return in the
  // order in which they were accepted, as on one AXI ID, and beats of
  // different tags interleave in random order, so reads of different layers
  // complete out of order. r_share is the percentage of clocks in which the
  // R channel is free for layer beats.
  typedef struct {
    int                    tag;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    sent;
    longint                due;
    bit                    failed;
  } read_t;

  read_t  reads             [         $];
  int     lat_min;
  int     lat_max;
  int     r_share;
  int     req_ready_percent;
  bit     abort_seen;
  longint reads_failed;
  longint reads_total;
  int     beat_log          [logic        [AXI_ADDR_W-1:0]];
  int     in_flight         [NUM_LAYERS];
  int     in_flight_max     [NUM_LAYERS];
  longint split_reads;
  longint reordered;
  longint interleaved;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_if.req_ready <= 1'b0;
      rd_if.rsp_valid <= 1'b0;
      reads.delete();
      for (int l = 0; l < NUM_LAYERS; l++) in_flight[l] = 0;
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
        if (read.tag >= NUM_LAYERS) begin
          fail($sformatf("read with tag %0d", read.tag));
        end else begin
          reads.push_back(read);
          reads_total++;
          in_flight[read.tag]++;
          if (in_flight[read.tag] > in_flight_max[read.tag]) begin
            in_flight_max[read.tag] = in_flight[read.tag];
          end
          if (int'(read.addr % PageBytes) + 32 * read.beats == PageBytes && read.beats < 16) begin
            split_reads++;
          end
          for (int b = 0; b < read.beats; b++) begin
            automatic logic [AXI_ADDR_W-1:0] beat_address = read.addr + AXI_ADDR_W'(32 * b);
            if (beat_log.exists(beat_address)) beat_log[beat_address]++;
            else beat_log[beat_address] = 1;
          end
        end
      end
      rd_if.req_ready <= ($urandom_range(99, 0) < req_ready_percent);

      // One beat of a random due read that is the oldest of its tag
      if ($urandom_range(99, 0) < r_share) begin
        automatic int due[$];
        automatic bit older[NUM_LAYERS] = '{default: 1'b0};
        foreach (reads[i]) begin
          if (!older[reads[i].tag] && reads[i].due <= cycle) due.push_back(i);
          older[reads[i].tag] = 1'b1;
        end
        if (due.size() > 0) begin
          automatic int i = due[$urandom_range(due.size()-1, 0)];
          logic [AXI_ADDR_W-1:0] beat_address;
          beat_address = reads[i].addr + AXI_ADDR_W'(32 * reads[i].sent);
          rd_if.rsp_valid <= 1'b1;
          rd_if.rsp_tag   <= RD_TAG_W'(reads[i].tag);
          for (int k = 0; k < 4; k++) rd_if.rsp_data[64*k+:64] <= word_at(beat_address + 8 * k);
          rd_if.rsp_err <= beat_fails(beat_address);
          if (beat_fails(beat_address)) reads[i].failed = 1'b1;
          for (int j = 0; j < i; j++) begin
            if (reads[j].sent > 0 && reads[i].sent > 0) begin
              interleaved++;
              break;
            end
          end
          reads[i].sent++;
          rd_if.rsp_last <= reads[i].sent == reads[i].beats;
          if (reads[i].sent == reads[i].beats) begin
            if (i > 0) reordered++;
            if (reads[i].failed && !frame_if.abort && !abort_seen) reads_failed++;
            in_flight[reads[i].tag]--;
            reads.delete(i);
          end
        end
      end
    end
  end

  // Error events, and none for a read dropped by an abort
  longint err_events;
  logic   abort_q;
  logic   rst_q = 1'b1;

  always @(posedge clk) begin
    abort_q <= frame_if.abort;
    rst_q   <= rst_n;
    if (rst_n && err_evt) begin
      err_events++;
      if (abort_q) fail("error event after an abort");
    end
    if (!rst_n && !rst_q && (rd_if.req_valid || layer_if.valid != '0)) begin
      fail("read or layer quad offered in reset");
    end
    if (rst_n && frame_if.abort && layer_if.valid != '0) begin
      fail("layer quad offered after an abort");
    end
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
      if (!cfg.layer[l].en || clip_w[l] == 0 || clip_h[l] == 0) begin
        clip_w[l] = 0;
        clip_h[l] = 0;
      end
    end
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] quad_address(int l, int row, int col);
    return cfg.layer[l].base + AXI_ADDR_W'(row) * AXI_ADDR_W'(cfg.layer[l].stride)
        + AXI_ADDR_W'(32 * col);
  endfunction

  // A piece of a row fails when any beat in it fails
  function automatic bit unit_fails(int l, int row, int col);
    int first = (col / UnitQuads) * UnitQuads;
    int last = first + UnitQuads;
    if (last > clip_w[l]) last = clip_w[l];
    for (int c = first; c < last; c++) begin
      if (beat_fails(quad_address(l, row, c))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Shape statistics of the visible rows
  bit     width_seen [WidthClasses];
  longint page_rows;
  longint piece_rows;

  function automatic int width_class(int w);
    if (w == 1) return 0;
    if (w <= 4) return 1;
    if (w <= 15) return 2;
    if (w == 16) return 3;
    if (w <= 255) return 4;
    if (w == 256) return 5;
    if (w <= 767) return 6;
    return 7;
  endfunction

  function automatic void count_shapes();
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (clip_w[l] > 0) begin
        width_seen[width_class(clip_w[l])] = 1'b1;
        if (clip_w[l] > UnitQuads) piece_rows += clip_h[l];
        for (int row = 0; row < clip_h[l]; row++) begin
          logic [AXI_ADDR_W-1:0] first = quad_address(l, row, 0);
          logic [AXI_ADDR_W-1:0] last = quad_address(l, row, clip_w[l] - 1);
          if (first[AXI_ADDR_W-1:12] != last[AXI_ADDR_W-1:12]) page_rows++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Compositor model
  // ==========================================================================
  // Walks the raster, takes the quads of every covered layer in one clock
  // as the compositor does, and checks each against memory. When paced, a
  // token bucket holds it to the display rate with a lead of 512 quads, the
  // depth of the output FIFO.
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
  longint                  delivered      [NUM_LAYERS];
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
            delivered[l]++;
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
  // Read order and layer choice
  // ==========================================================================
`ifdef PA_REDUCED
  localparam int FifoQuads = 192;
`else
  localparam int FifoQuads = 384;
`endif
  localparam int PieceWindow = 16;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    line;
    bit                    piece_end;
  } planned_read_t;

  planned_read_t plan              [NUM_LAYERS] [$];
  int            plan_width        [NUM_LAYERS];
  int            next_read         [NUM_LAYERS];
  int            quads_requested   [NUM_LAYERS];
  int            quads_taken       [NUM_LAYERS];
  int            reads_open        [NUM_LAYERS];
  int            pieces_requested  [NUM_LAYERS];
  int            pieces_passed     [NUM_LAYERS];
  int            take_col          [NUM_LAYERS];
  bit            able              [NUM_LAYERS];
  bit            choice_armed;
  longint        choices_checked;
  longint        choices_contested;
  longint        choices_tied;

  // Rows top to bottom, bursts left to right
  function automatic void plan_reads();
    for (int l = 0; l < NUM_LAYERS; l++) begin
      int col_end = int'(cfg.layer[l].qx0) + int'(cfg.layer[l].qw);
      int line_end = int'(cfg.layer[l].y0) + int'(cfg.layer[l].h);
      int width;
      int rows;
      if (col_end > int'(disp.hact)) col_end = int'(disp.hact);
      if (line_end > int'(disp.vact)) line_end = int'(disp.vact);
      width = col_end - int'(cfg.layer[l].qx0);
      rows  = line_end - int'(cfg.layer[l].y0);
      if (!cfg.layer[l].en || width <= 0 || rows <= 0) begin
        width = 0;
        rows  = 0;
      end
      plan[l].delete();
      plan_width[l] = width;
      for (int row = 0; row < rows; row++) begin
        int col = 0;
        while (col < width) begin
          planned_read_t read;
          int piece_left = UnitQuads - col % UnitQuads;
          int page_left;
          if (piece_left > width - col) piece_left = width - col;
          read.addr  = quad_address(l, row, col);
          page_left  = (PageBytes - int'(read.addr % PageBytes)) / 32;
          read.beats = (piece_left < ReadsMax) ? piece_left : ReadsMax;
          if (page_left < read.beats) read.beats = page_left;
          read.line = int'(cfg.layer[l].y0) + row;
          read.piece_end = read.beats == piece_left;
          plan[l].push_back(read);
          col += read.beats;
        end
      end
    end
  endfunction

  function automatic bit can_request(int l);
    if (next_read[l] >= plan[l].size()) return 1'b0;
    return quads_requested[l] - quads_taken[l] + plan[l][next_read[l]].beats <= FifoQuads
        && reads_open[l] < ReadsMax && pieces_requested[l] - pieces_passed[l] < PieceWindow;
  endfunction

  function automatic void clear_layers();
    for (int l = 0; l < NUM_LAYERS; l++) begin
      next_read[l]        = 0;
      quads_requested[l]  = 0;
      quads_taken[l]      = 0;
      reads_open[l]       = 0;
      pieces_requested[l] = 0;
      pieces_passed[l]    = 0;
      take_col[l]         = 0;
    end
  endfunction

  // Only an issue makes a layer less able to request, so a layer able at the
  // accept of one read is still able when the unit picks the next. The unit
  // registers its choice, so the snapshot counts every read accepted up to
  // this clock but the last beats and taken quads of earlier clocks only.
  // Quads taken stand in for quads passed on. The unit frees room and pieces
  // when a quad enters its read stage of 3 quads, so the snapshot can miss
  // an able layer but never claims one that is not.
  function automatic void take_snapshot();
    for (int l = 0; l < NUM_LAYERS; l++) able[l] = can_request(l);
  endfunction

  function automatic void check_read();
    int            l = int'(rd_if.req_tag);
    int            beats = int'(rd_if.req_len) + 1;
    planned_read_t expected;
    bit            contested;
    bit            tied;
    if (l >= NUM_LAYERS) return;
    if (frame_if.abort || !choice_armed) begin
      fail($sformatf("layer %0d read at %h outside a running frame", l + 1, rd_if.req_addr));
      return;
    end
    if (next_read[l] >= plan[l].size()) begin
      fail($sformatf("layer %0d read at %h after its last planned read", l + 1, rd_if.req_addr));
      return;
    end
    expected = plan[l][next_read[l]];
    if (rd_if.req_addr != expected.addr || beats != expected.beats) begin
      fail($sformatf(
           "layer %0d read %0d at %h of %0d beats, expected %h of %0d beats",
           l + 1,
           next_read[l],
           rd_if.req_addr,
           beats,
           expected.addr,
           expected.beats
           ));
    end

    // Earlier waiting layers
    contested = 1'b0;
    tied = 1'b0;
    for (int m = 0; m < NUM_LAYERS; m++) begin
      if (m != l && able[m]) begin
        int line = plan[m][next_read[m]].line;
        contested = 1'b1;
        if (line == expected.line) tied = 1'b1;
        if (line < expected.line || (line == expected.line && m < l)) begin
          fail($sformatf(
               "layer %0d read for line %0d chosen while layer %0d could request for line %0d",
               l + 1,
               expected.line,
               m + 1,
               line
               ));
        end
      end
    end
    choices_checked++;
    if (contested) choices_contested++;
    if (tied) choices_tied++;

    quads_requested[l] += expected.beats;
    reads_open[l]++;
    if (expected.piece_end) pieces_requested[l]++;
    next_read[l]++;
  endfunction

  function automatic void take_quad(int l);
    bit row_end = take_col[l] + 1 == plan_width[l];
    quads_taken[l]++;
    if (row_end || take_col[l] % UnitQuads == UnitQuads - 1) pieces_passed[l]++;
    take_col[l] = row_end ? 0 : take_col[l] + 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      choice_armed = 1'b0;
      for (int l = 0; l < NUM_LAYERS; l++) plan[l].delete();
      clear_layers();
    end else if (frame_if.flush) begin
      plan_reads();
      clear_layers();
      take_snapshot();
      choice_armed = 1'b1;
    end else begin
      if (rd_if.req_valid && rd_if.req_ready) begin
        check_read();
        take_snapshot();
      end
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (layer_if.valid[l] && layer_if.ready[l]) take_quad(l);
      end
      if (rd_if.rsp_valid && rd_if.rsp_last && int'(rd_if.rsp_tag) < NUM_LAYERS) begin
        reads_open[int'(rd_if.rsp_tag)]--;
      end
      if (frame_if.abort) choice_armed = 1'b0;
    end
  end

  // ==========================================================================
  // Frame sequencing
  // ==========================================================================
  int lead;
  int abort_depth;
  int abort_depth_seen;

  task automatic wait_idle();
    while (reads.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  function automatic int deepest_tag();
    int deepest = 0;
    for (int l = 0; l < NUM_LAYERS; l++) if (in_flight[l] > deepest) deepest = in_flight[l];
    return deepest;
  endfunction

  // An abort comes abort_after clocks into the frame, or, with abort_depth
  // set, at the first clock after that in which one tag has at least
  // abort_depth reads in flight.
  task automatic run_frame(int abort_after, bit flushed = 1'b0);
    longint start;
    bit     aborted;
    aborted = 1'b0;
    if (!flushed) wait_idle();
    clip();
    count_shapes();
    beat_log.delete();
    reads_failed = 0;
    err_events   = 0;
    abort_seen   = 1'b0;
    for (int l = 0; l < NUM_LAYERS; l++) delivered[l] = 0;
    if (!flushed) begin
      @(posedge clk);
      frame_if.flush <= 1'b1;
    end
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
      if (abort_after > 0 && cycle - start >= abort_after
          && (abort_depth == 0 || deepest_tag() >= abort_depth)) begin
        if (deepest_tag() > abort_depth_seen) abort_depth_seen = deepest_tag();
        frame_if.abort <= 1'b1;
        frame_if.run   <= 1'b0;
        cons_active    <= 1'b0;
        cons_aborted   <= 1'b1;
        abort_seen = 1'b1;
        aborted = 1'b1;
        break;
      end
    end
    if (!aborted) begin
      repeat (4) @(posedge clk);
      frame_if.run <= 1'b0;
      if (layer_if.valid != '0) fail("layer quad offered beyond the rectangles");
      if (reads.size() != 0) fail($sformatf("%0d reads in flight at frame end", reads.size()));
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (delivered[l] != longint'(clip_w[l]) * longint'(clip_h[l])) begin
          fail($sformatf(
               "layer %0d delivered %0d quads, expected %0d",
               l + 1,
               delivered[l],
               clip_w[l] * clip_h[l]
               ));
        end
        for (int row = 0; row < clip_h[l]; row++) begin
          for (int col = 0; col < clip_w[l]; col++) begin
            logic [AXI_ADDR_W-1:0] a = quad_address(l, row, col);
            if (!beat_log.exists(a)) begin
              fail($sformatf("layer %0d row %0d col %0d never read", l + 1, row, col));
            end else begin
              beat_log[a]--;
              if (beat_log[a] == 0) beat_log.delete(a);
            end
          end
        end
      end
      if (beat_log.size() != 0)
        fail($sformatf("%0d beats read outside the layers or twice", beat_log.size()));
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

  // Row 0 starts quads_before quads below a 4 KB boundary
  function automatic void below_page(int l, int quads_before);
    cfg.layer[l].base[11:0] = 12'(PageBytes - 32 * quads_before);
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

  // A failing beat at one quad of one row
  function automatic void fail_quad(int l, int row, int col);
    range_t r;
    r.lo = quad_address(l, row, col);
    r.hi = r.lo + 32;
    err_ranges.push_back(r);
  endfunction

  // ==========================================================================
  // Layer budget
  // ==========================================================================
  // 64 DISP_HTOT / 195 visible quads per line over all layers, at most 256.
  // A line of DISP_HTOT display clocks lasts DISP_HTOT x 320 / 232 core
  // clocks.
  int htot;

  function automatic int budget_quads();
    int quads = (64 * htot) / 195;
    return (quads > 256) ? 256 : quads;
  endfunction

  function automatic int line_clocks();
    return (htot * 320 + 231) / 232;
  endfunction

  function automatic int widest_line();
    int widest = 0;
    for (int y = 0; y < vact; y++) begin
      int sum = 0;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (clip_w[l] > 0 && y >= int'(cfg.layer[l].y0) && y < int'(cfg.layer[l].y0) + clip_h[l])
          sum += clip_w[l];
      end
      if (sum > widest) widest = sum;
    end
    return widest;
  endfunction

  function automatic void set_timing(int quads, int lines, int total);
    hact = quads;
    vact = lines;
    htot = total;
    disp.hact = OUT_QX_W'(hact);
    disp.vact = OUT_Y_W'(vact);
    disp.htot = HTOT_W'(htot);
  endfunction

  // Three layers whose widths add up to the budget, over every line
  function automatic void budget_layers();
    int budget = budget_quads();
    int cut_a = $urandom_range(budget, 0);
    int cut_b = $urandom_range(budget, 0);
    int widths[NUM_LAYERS];
    if (cut_a > cut_b) begin
      int t = cut_a;
      cut_a = cut_b;
      cut_b = t;
    end
    widths[0] = cut_a;
    widths[1] = cut_b - cut_a;
    widths[2] = budget - cut_b;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      set_layer(l, widths[l] > 0, $urandom_range(hact - widths[l], 0), 0, widths[l], vact);
      if ($urandom_range(3, 0) == 0) begin
        cfg.layer[l].stride = LAYER_STRIDE_W'(32 * $urandom_range(widths[l] + 1, 0));
      end
    end
  endfunction

  int budget_frames;
  int budget_waits;
  bit budget_shape_ok;

  task automatic budget_frame(string label);
    clip();
    if (widest_line() != budget_quads()) begin
      fail($sformatf(
           "%s: %0d quads on the widest line, budget %0d", label, widest_line(), budget_quads()));
    end
    token_gain = hact;
    token_cost = line_clocks();
    token_cap  = token_cost * 512;
    waits      = 0;
    run_frame(0);
    budget_frames++;
    budget_waits += int'(waits);
    $display("  %s: %0d x %0d quads, widths %0d %0d %0d, %0d waits", label, hact, vact, clip_w[0],
             clip_w[1], clip_w[2], waits);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  int width_classes_seen;
  longint contested_before;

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
    abort_depth = 0;
    htot = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // ------------------------------------------------------------------------
    // Directed placements on a small window
    // ------------------------------------------------------------------------
    set_timing(16, 12, 20);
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

    // ------------------------------------------------------------------------
    // Width classes on full-size lines, across 4 KB and piece boundaries,
    // with failing beats in the last read of pieces
    // ------------------------------------------------------------------------
    set_timing(768, 4, 780);
    lat_min = LatencyMin;
    lat_max = LatencyMax;
    stall_percent = 10;
    r_share = 70;
    set_layer(0, 1'b1, 0, 0, 1, 4);
    set_layer(1, 1'b1, 100, 0, 3, 4);
    set_layer(2, 1'b1, 760, 0, 9, 4);
    below_page(1, 2);
    below_page(2, 4);
    clip();
    err_ranges.delete();
    fail_quad(2, 1, clip_w[2] - 1);
    fail_quad(0, 2, 0);
    run_frame(0);
    set_layer(0, 1'b1, 10, 0, 16, 4);
    set_layer(1, 1'b1, 300, 0, 200, 4);
    set_layer(2, 1'b1, 512, 0, 256, 4);
    below_page(0, 9);
    below_page(1, 37);
    below_page(2, 130);
    clip();
    err_ranges.delete();
    fail_quad(0, 3, 15);
    fail_quad(1, 0, 199);
    fail_quad(2, 2, 255);
    run_frame(0);
    set_layer(0, 1'b1, 0, 0, 768, 4);
    set_layer(1, 1'b1, 400, 0, 300, 4);
    set_layer(2, 1'b1, 100, 0, 640, 4);
    below_page(0, 200);
    below_page(1, 250);
    below_page(2, 3);
    clip();
    err_ranges.delete();
    fail_quad(0, 0, 767);
    fail_quad(0, 1, 255);
    fail_quad(0, 3, 256);
    fail_quad(1, 1, 255);
    fail_quad(1, 2, 299);
    fail_quad(2, 2, 511);
    run_frame(0);
    set_layer(0, 1'b1, 1, 0, 767, 4);
    set_layer(1, 1'b1, 0, 1, 257, 3);
    set_layer(2, 1'b1, 766, 0, 2, 4);
    below_page(0, 1);
    below_page(1, 256);
    clip();
    err_ranges.delete();
    fail_quad(0, 0, 511);
    fail_quad(1, 0, 256);
    fail_quad(2, 3, 1);
    run_frame(0);
    width_classes_seen = 0;
    foreach (width_seen[c]) if (width_seen[c]) width_classes_seen++;
    $display(
        "width classes: %0d of %0d seen, %0d rows across 4 KB, %0d rows across a piece, %0d reads ending at 4 KB, %0d transparent quads, %0d errors",
        width_classes_seen, WidthClasses, page_rows, piece_rows, split_reads, err_quads, errors);
    if (width_classes_seen != WidthClasses || page_rows == 0 || piece_rows == 0
        || split_reads == 0 || err_quads == 0) begin
      fail("width classes, boundaries or failed pieces not all covered");
    end

    // ------------------------------------------------------------------------
    // Random placements, latency, stalls and read errors
    // ------------------------------------------------------------------------
    for (int f = 0; f < 80; f++) begin
      set_timing($urandom_range(48, 4), $urandom_range(24, 2), 0);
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
    $display("read order: %0d reads, %0d completed ahead of an older read, %0d beats interleaved",
             reads_total, reordered, interleaved);
    if (reordered == 0 || interleaved == 0) fail("reads never reordered or interleaved");

    // ------------------------------------------------------------------------
    // Layers competing for the read port, with rows on the same and
    // neighbouring lines that mostly end in the same column. Two frames of
    // every four starve the port, which keeps several layers able at once
    // in mid-frame. The others stall the compositor, so that the FIFO, the
    // piece window or the reads in flight hold the layers back.
    // ------------------------------------------------------------------------
    contested_before = choices_contested;
    for (int f = 0; f < 16; f++) begin
      automatic int first_line = $urandom_range(3, 0);
      automatic bit starved = f % 4 < 2;
      set_timing(32, 40, 0);
      for (int l = 0; l < NUM_LAYERS; l++) begin
        automatic int qw = (f % 2 == 0) ? $urandom_range(8, 1) : $urandom_range(hact, 17);
        automatic int qx0 = ($urandom_range(3, 0) != 0) ? hact - qw : $urandom_range(hact - qw, 0);
        automatic int y0 = first_line + $urandom_range(1, 0);
        set_layer(l, 1'b1, qx0, y0, qw, vact - y0);
      end
      err_ranges.delete();
      lat_min = starved ? $urandom_range(30, 10) : $urandom_range(60, 10);
      lat_max = lat_min + (starved ? $urandom_range(60, 0) : $urandom_range(200, 0));
      r_share = $urandom_range(100, 50);
      stall_percent = starved ? $urandom_range(20, 0) : $urandom_range(60, 30);
      req_ready_percent = starved ? $urandom_range(30, 5) : $urandom_range(90, 60);
      run_frame(0);
    end
    req_ready_percent = 70;
    $display("competing layers: %0d reads chosen while another layer could request, %0d errors",
             choices_contested - contested_before, errors);

    // ------------------------------------------------------------------------
    // Aborts with several reads in flight on one ID, each followed by a
    // checked frame
    // ------------------------------------------------------------------------
    set_timing(64, 40, 0);
    lat_min = LatencyMax - 40;
    lat_max = LatencyMax;
    stall_percent = 0;
    r_share = 60;
    abort_depth_seen = 0;
    for (int a = 0; a < 3; a++) begin
      set_layer(0, 1'b1, 0, 0, 1 + 20 * a, vact);
      set_layer(1, 1'b1, 10, 3, 2, vact);
      set_layer(2, a != 1, 30, 0, 33, vact);
      random_errors(3);
      abort_depth = 6 + 2 * a;
      run_frame(100 + 300 * a);
      abort_depth = 0;
      set_layer(0, 1'b1, 5, 0, 20, vact);
      set_layer(1, 1'b1, 0, 0, 64, vact);
      set_layer(2, 1'b1, 40, 2, 24, 10);
      random_errors(2);
      run_frame(0);
    end
    $display("aborts: %0d reads in flight on one ID at an abort at most, %0d errors",
             abort_depth_seen, errors);
    if (abort_depth_seen < 6) fail("no abort with several reads in flight on one ID");

    // ------------------------------------------------------------------------
    // Reset in mid-frame, and a flush in the first clock after it
    // ------------------------------------------------------------------------
    set_timing(48, 30, 0);
    set_layer(0, 1'b1, 0, 0, 20, vact);
    set_layer(1, 1'b1, 10, 0, 30, vact);
    set_layer(2, 1'b1, 40, 0, 8, vact);
    err_ranges.delete();
    lat_min = LatencyMin;
    lat_max = LatencyMax;
    r_share = 50;
    wait_idle();
    clip();
    @(posedge clk);
    frame_if.flush <= 1'b1;
    @(posedge clk);
    frame_if.flush <= 1'b0;
    frame_if.run   <= 1'b1;
    repeat (300) @(posedge clk);
    cons_line   <= 0;
    cons_q      <= 0;
    cons_active <= 1'b1;
    repeat (2500) @(posedge clk);
    if (reads.size() < 2) fail("reset in mid-frame with fewer than two reads in flight");
    rst_n <= 1'b0;
    cons_active <= 1'b0;
    frame_if.run <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    frame_if.flush <= 1'b1;
    set_layer(0, 1'b1, 3, 1, 17, vact);
    set_layer(1, 1'b1, 0, 0, 48, vact - 1);
    set_layer(2, 1'b1, 47, 2, 1, vact);
    run_frame(0, 1'b1);
    $display("reset in mid-frame: next frame checked, %0d errors", errors);

    // ------------------------------------------------------------------------
    // Layer budget at full rate, paced like the display, R channel half
    // taken by tile data, latency 150 ns to 1 us
    // ------------------------------------------------------------------------
    for (int l = 0; l < NUM_LAYERS; l++) in_flight_max[l] = 0;
    stall_percent = 0;
    paced = 1'b1;
    r_share = 50;
    lat_min = LatencyMin;
    lat_max = LatencyMax;
    err_ranges.delete();
    lead = 2000;
    budget_frames = 0;
    budget_waits = 0;

    // 768 x 768 window, 64 quads a line
    set_timing(192, 64, 195);
    set_layer(0, 1'b1, 0, 0, 24, vact);
    set_layer(1, 1'b1, 10, 0, 20, vact);
    set_layer(2, 1'b1, 20, 0, 20, vact);
    budget_frame("window, three overlapping narrow layers");
    set_layer(0, 1'b1, 128, 0, 64, vact);
    set_layer(1, 1'b0, 0, 0, 0, 0);
    set_layer(2, 1'b0, 0, 0, 0, 0);
    below_page(0, 30);
    budget_frame("window, one layer");
    set_layer(0, 1'b1, 191, 0, 1, vact);
    set_layer(1, 1'b1, 0, 0, 1, vact);
    set_layer(2, 1'b1, 60, 0, 62, vact);
    budget_frame("window, one-quad rows");
    for (int f = 0; f < 3; f++) begin
      budget_layers();
      budget_frame("window, random");
    end

    // Full-size lines, 256 quads a line
    set_timing(768, 20, 780);
    set_layer(0, 1'b1, 100, 0, 128, vact);
    set_layer(1, 1'b1, 500, 0, 64, vact);
    set_layer(2, 1'b1, 140, 0, 64, vact);
    budget_frame("full size, three layers");
    set_layer(0, 1'b1, 512, 0, 256, vact);
    set_layer(1, 1'b0, 0, 0, 0, 0);
    set_layer(2, 1'b0, 0, 0, 0, 0);
    below_page(0, 100);
    budget_frame("full size, one piece a line");
    set_layer(0, 1'b1, 0, 0, 86, vact);
    set_layer(1, 1'b1, 20, 0, 85, vact);
    set_layer(2, 1'b1, 40, 0, 85, vact);
    for (int l = 0; l < NUM_LAYERS; l++) below_page(l, 10 + 30 * l);
    budget_frame("full size, overlapping");
    for (int f = 0; f < 2; f++) begin
      budget_layers();
      budget_frame("full size, random");
    end

    $display(
        "layer budget, latency 150 ns to 1 us, R channel half busy: %0d frames, %0d waits, reads in flight per layer at most %0d %0d %0d",
        budget_frames, budget_waits, in_flight_max[0], in_flight_max[1], in_flight_max[2]);
    if (budget_waits != 0) fail("compositor waited on a layer inside the budget");
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (in_flight_max[l] < 2 || in_flight_max[l] > ReadsMax) begin
        fail($sformatf("layer %0d had at most %0d reads in flight", l + 1, in_flight_max[l]));
      end
    end

    $display(
        "layer choice: %0d reads checked, %0d with another layer able to request, %0d of them on a tie",
        choices_checked, choices_contested, choices_tied);
    if (choices_contested == 0) fail("no read chosen while another layer could request");

    if (errors == 0 && quads_checked > 0) $display("PASS %0d quads checked", quads_checked);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
