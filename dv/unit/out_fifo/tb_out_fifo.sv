// ============================================================================
// tb_out_fifo.sv : display timing, output FIFO and frame control test
// ============================================================================

module tb_out_fifo;
  import pa_pkg::*;

  localparam longint WatchdogCycles = 3_000_000;

  // Small raster: three slices, the last one partial
  localparam int Hact = 64;
  localparam int Htot = 80;
  localparam int Vact = 80;
  localparam int Vtot = 84;
  localparam int Blank = Vtot - Vact;
  localparam int FrameQuads = Hact * Vact;
  localparam int Slices = (Vact + SLICE_LINES - 1) / SLICE_LINES;

  typedef enum int {
    M_NORMAL,
    M_LATE,
    M_LATE_EDGE,
    M_STALL,
    M_STALE,
    M_NO_SOF,
    M_DISABLE
  } mode_e;

  typedef struct {
    logic [1:0] frame_num;
    bit         streamed;
    bit         interrupted;
    int         underflow_at;
    int         valid_count;
  } record_t;

  // ==========================================================================
  // Clocks, resets and watchdog
  // ==========================================================================
  logic   clk_core = 1'b0;
  logic   clk_disp = 1'b0;
  logic   rst_core_n;
  logic   rst_disp_n;
  int     errors = 0;
  longint disp_cycles = 0;

  always #1562 clk_core = !clk_core;
  always #2155 clk_disp = !clk_disp;

  always @(posedge clk_disp) begin
    disp_cycles <= disp_cycles + 1;
    if (disp_cycles > WatchdogCycles) begin
      $fatal(1, "tb_out_fifo: watchdog expired");
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("%0t tb_out_fifo: ERROR %s", $time, what);
    if (errors > 20) begin
      $fatal(1, "tb_out_fifo: too many errors");
    end
  endtask

  // ==========================================================================
  // Register model in the core domain
  // ==========================================================================
  logic                        disp_en;
  logic                        eye_en;
  disp_cfg_t                   disp_cfg;
  rgb_t                        fallback_active;
  rgb_t                        fallback_table     [4];
  logic                        cfg_frame_start;
  logic      [FRAME_NUM_W-1:0] cfg_frame_num;
  logic                        cfg_slice_latch;
  logic      [    SLICE_W-1:0] cfg_latch_slice;

  logic                        core_frame_start;
  logic      [FRAME_NUM_W-1:0] core_frame_num;
  logic                        core_slice_latch;
  logic      [    SLICE_W-1:0] core_slice;
  logic                        core_running;
  logic                        core_disp_in_reset;

  // The active fallback color changes in the swap cycle and the eye sees
  // the frame start one clock later, as in the register file.
  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      disp_en         <= 1'b0;
      eye_en          <= 1'b0;
      fallback_active <= '0;
      cfg_frame_start <= 1'b0;
      cfg_slice_latch <= 1'b0;
      cfg_frame_num   <= '0;
      cfg_latch_slice <= '0;
    end else begin
      cfg_frame_start <= core_frame_start;
      cfg_slice_latch <= core_slice_latch;
      if (core_frame_start) begin
        rgb_t color;
        color = rgb_t'($urandom);
        fallback_active <= color;
        fallback_table[core_frame_num] = color;
        cfg_frame_num <= core_frame_num;
      end
      if (core_slice_latch) begin
        cfg_latch_slice <= core_slice;
      end
    end
  end

  // ==========================================================================
  // Units under test
  // ==========================================================================
  pa_disp_if disp ();
  pa_frame_if frame ();
  pa_out_if out ();
  pa_stream_if stream ();

  logic             line_done;
  logic             underflow;
  logic             cnt_substituted;
  logic             in_frame;
  logic [IRQ_W-1:0] ctrl_evt;
  logic             cnt_frame;
  logic             cnt_abort;
  logic             cnt_pose_overrun;

  pa_disp_timing u_timing (
      .clk_disp          (clk_disp),
      .rst_disp_n        (rst_disp_n),
      .clk_core          (clk_core),
      .rst_core_n        (rst_core_n),
      .disp_en           (disp_en),
      .disp_cfg          (disp_cfg),
      .disp              (disp),
      .core_frame_start  (core_frame_start),
      .core_frame_num    (core_frame_num),
      .core_slice_latch  (core_slice_latch),
      .core_slice        (core_slice),
      .core_running      (core_running),
      .core_disp_in_reset(core_disp_in_reset)
  );

  pa_frame_ctrl u_ctrl (
      .clk             (clk_core),
      .rst_n           (rst_core_n),
      .enable          (eye_en),
      .disp_in_reset   (core_disp_in_reset),
      .frame_start     (cfg_frame_start),
      .frame_num       (cfg_frame_num),
      .slice_latch     (cfg_slice_latch),
      .latch_slice     (cfg_latch_slice),
      .vact            (disp_cfg.vact),
      .underflow       (underflow),
      .line_done       (line_done),
      .frame           (frame),
      .in_frame        (in_frame),
      .evt             (ctrl_evt),
      .cnt_frame       (cnt_frame),
      .cnt_abort       (cnt_abort),
      .cnt_pose_overrun(cnt_pose_overrun)
  );

  pa_out_fifo u_fifo (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .clk_disp       (clk_disp),
      .rst_disp_n     (rst_disp_n),
      .in             (out),
      .frame          (frame),
      .eye_en         (eye_en),
      .cfg_load       (cfg_frame_start),
      .fallback_color (fallback_active),
      .line_done      (line_done),
      .underflow      (underflow),
      .cnt_substituted(cnt_substituted),
      .disp           (disp),
      .stream         (stream)
  );

  // ==========================================================================
  // Quad contents
  // ==========================================================================
  // The four pixels of a data quad always differ in their low bits, and a
  // fallback quad repeats one color, so the two are never confused.
  function automatic logic [QUAD_W-1:0] quad_data(int unsigned salt, int idx);
    logic        [QUAD_W-1:0] data;
    int unsigned              h;
    h = salt ^ (32'(idx) * 32'h9E37_79B9);
    for (int k = 0; k < QUAD_PIX; k++) begin
      h = (h ^ (h >> 13)) * 32'h5BD1_E995 + 32'(k);
      data[PIX_W*k+:PIX_W] = {h[29:2], 2'(k)};
    end
    return data;
  endfunction

  function automatic bit is_fallback(logic [QUAD_W-1:0] data);
    for (int k = 1; k < QUAD_PIX; k++) begin
      if (data[PIX_W*k+:PIX_W] != data[PIX_W-1:0]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Display-side observers
  // ==========================================================================
  int unsigned       salt_table               [4];
  bit                salt_valid               [4];
  int                sof_count = 0;
  int                edge_count = 0;
  int                frame_count = 0;
  record_t           records                  [$];
  int                hpos;
  int                vpos;
  bit                tracking;
  int                next_latch_slice;
  logic        [1:0] expected_frame_num;
  bit                frame_num_known;
  int                latch_lead;

  // Registered display signals, aligned with the stream
  logic              active_d;
  logic              sof_d;
  logic              sol_d;
  logic              eol_d;
  logic        [1:0] frame_num_d;
  logic              disp_reset_before = 1'b0;

  int                stream_idx;
  bit                stream_failed;
  int                fallback_clocks = 0;
  int                stream_underflows = 0;

  // Timing generator against its own position model
  always @(posedge clk_disp) begin
    if (!rst_disp_n) begin
      tracking <= 1'b0;
      frame_num_known = 1'b0;
    end else begin
      if (disp.frame_start) begin
        if (tracking && !(hpos == Htot - 1 && vpos == Vtot - 1)) begin
          fail($sformatf("frame start at line %0d clock %0d", vpos, hpos));
        end
        if (frame_num_known && disp.frame_num != expected_frame_num) begin
          fail($sformatf("frame number %0d, expected %0d", disp.frame_num, expected_frame_num));
        end
        expected_frame_num = disp.frame_num + 2'd1;
        frame_num_known    = 1'b1;
        tracking <= 1'b1;
        hpos     <= 0;
        vpos     <= 0;
        next_latch_slice = 0;
        if (records.size() > 0) begin
          records[$].interrupted |= records[$].streamed && records[$].valid_count != FrameQuads;
        end
        records.push_back('{frame_num: disp.frame_num, streamed: 0, interrupted: 0,
                          underflow_at: -1, valid_count: 0});
        frame_count++;
      end else if (!disp.running) begin
        tracking <= 1'b0;
      end else if (tracking) begin
        if (hpos == Htot - 1) begin
          hpos <= 0;
          vpos <= vpos + 1;
        end else begin
          hpos <= hpos + 1;
        end
      end

      // Markers follow the position, counted from the frame start
      if (disp.frame_start || tracking) begin
        int h;
        int v;
        bit act;
        h   = disp.frame_start ? 0 : ((hpos == Htot - 1) ? 0 : hpos + 1);
        v   = disp.frame_start ? 0 : ((hpos == Htot - 1) ? vpos + 1 : vpos);
        act = v >= Blank && h < Hact;
        if (disp.running && (disp.active != act || disp.sol != (act && h == 0) ||
            disp.eol != (act && h == Hact - 1) || disp.sof != (act && h == 0 && v == Blank))) begin
          fail($sformatf("markers at line %0d clock %0d", v, h));
        end
        if (v == Blank - 1 && h == Htot - 3) edge_count++;

        // Slice latch of slice s at LATCH_LEAD clocks before active line 32 s
        if (u_timing.event_valid && u_timing.event_word.slice_latch) begin
          int expect_clock;
          expect_clock = (Blank + SLICE_LINES * next_latch_slice) * Htot - latch_lead;
          if (v * Htot + h != expect_clock || u_timing.event_word.slice != next_latch_slice) begin
            fail($sformatf(
                 "latch of slice %0d at clock %0d, expected slice %0d at %0d",
                 u_timing.event_word.slice,
                 v * Htot + h,
                 next_latch_slice,
                 expect_clock
                 ));
          end
          next_latch_slice++;
        end
      end
      if (disp.sof) sof_count++;
    end
  end

  // Stream against the quads the producer wrote
  always @(posedge clk_disp) begin
    active_d          <= disp.active && disp.running;
    sof_d             <= disp.sof;
    sol_d             <= disp.sol;
    eol_d             <= disp.eol;
    frame_num_d       <= disp.frame_num;
    disp_reset_before <= !rst_disp_n;
    if (!rst_disp_n) begin
      active_d <= 1'b0;
      if (stream.valid) fail("stream valid in display reset");
    end else if (stream.valid) begin
      logic [QUAD_W-1:0] expected;
      logic [QUAD_W-1:0] data;
      data = stream.data;
      if (!active_d || stream.sof != sof_d || stream.sol != sol_d || stream.eol != eol_d) begin
        fail("stream markers outside the active window");
      end
      if (stream.sof) begin
        stream_idx    = 0;
        stream_failed = 1'b0;
        records[$].streamed = 1'b1;
      end
      if (records.size() > 0 && records[$].streamed) begin
        expected = quad_data(salt_table[frame_num_d], stream_idx);
        if (!stream_failed && salt_valid[frame_num_d] && data == expected) begin
          records[$].valid_count++;
        end else if (is_fallback(data)) begin
          if (data[PIX_W-1:0] != fallback_table[frame_num_d]) begin
            fail($sformatf(
                 "fallback color %h, expected %h", data[PIX_W-1:0], fallback_table[frame_num_d]));
          end
          if (!stream_failed) begin
            stream_failed           = 1'b1;
            records[$].underflow_at = stream_idx;
            stream_underflows++;
          end
          fallback_clocks++;
          records[$].valid_count++;
        end else begin
          fail($sformatf("quad %0d of frame %0d wrong", stream_idx, frame_num_d));
        end
        stream_idx++;
      end else begin
        fail("stream valid before a start of frame");
      end
    end else if (active_d && records.size() > 0 && records[$].streamed &&
                 !records[$].interrupted && disp.running) begin
      fail($sformatf("stream idle in active clock, quad %0d", stream_idx));
    end
  end

  // ==========================================================================
  // Producer in the core domain
  // ==========================================================================
  mode_e             next_mode = M_NORMAL;
  int                next_stall_at = -1;
  mode_e             mode;
  int                stall_at;
  bit                producing;
  int                quad_idx;
  int                stale_left;
  int                start_mark;
  int                late_wait;
  int unsigned       salt;
  logic        [1:0] producer_frame;
  int                rd_busy_left;
  int                underflow_pulses = 0;
  int                substituted_pulses = 0;
  int                overrun_events = 0;
  int                underflow_events = 0;
  logic              gap;
  logic              offer_after_reset;
  logic              first_after_reset;
  logic              offer_pending;
  logic              rst_seen;
  logic              rst_seen_before;

  function automatic int slice_of(int idx);
    return (idx / Hact) / SLICE_LINES;
  endfunction

  always_comb begin
    out.valid = 1'b0;
    out.data  = '0;
    if (offer_after_reset) begin
      out.valid = 1'b1;
    end else if (producing && !frame.abort && quad_idx < FrameQuads) begin
      if (stale_left > 0) begin
        out.valid      = 1'b1;
        out.data.frame = (mode == M_NO_SOF) ? producer_frame : producer_frame + 2'(stale_left);
        out.data.sof   = mode != M_NO_SOF && stale_left == 2;
        out.data.eol   = mode != M_NO_SOF && stale_left == 1;
        out.data.pix   = quad_data(salt ^ 32'hDEAD_0000, stale_left);
      end else if (quad_idx != stall_at && late_wait == 0 && !gap && slice_of(
              quad_idx
          ) < int'(frame.slices_latched)) begin
        out.valid      = 1'b1;
        out.data.frame = producer_frame;
        out.data.sof   = quad_idx == 0;
        out.data.eol   = (quad_idx % Hact) == Hact - 1;
        out.data.pix   = quad_data(salt, quad_idx);
      end
    end
  end

  // Random gaps, never inside an offer that is waiting for ready
  always @(posedge clk_core) begin
    gap <= !(out.valid && !out.ready) && ($urandom_range(0, 9) == 0);
  end

  assign frame.coord_slice = SLICE_W'(slice_of(quad_idx));
  assign frame.coord_done  = producing && quad_idx == FrameQuads;
  assign frame.rd_busy     = rd_busy_left > 0;

  // A junk quad is offered from the first clock after a core reset and held
  // until taken. It must not be taken in that first clock, and the display
  // discards it because the timing is stopped.
  assign first_after_reset = rst_seen && !rst_seen_before;
  assign offer_after_reset = first_after_reset || offer_pending;

  always @(posedge clk_core) begin
    rst_seen        <= rst_core_n;
    rst_seen_before <= rst_seen;
    if (!rst_core_n) begin
      offer_pending <= 1'b0;
    end else begin
      offer_pending <= offer_after_reset && !out.ready;
    end
  end

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      producing    <= 1'b0;
      quad_idx     <= 0;
      rd_busy_left <= 0;
      stale_left   <= 0;
      late_wait    <= 0;
    end else begin
      if (first_after_reset && out.ready) begin
        fail("output FIFO took a quad in the first clock after the core reset");
      end

      // STATUS bit 0 reads its reset value in the first clock after reset
      if (first_after_reset && core_running) begin
        fail("display running flag set in the first clock after the core reset");
      end

      if (cfg_frame_start) begin
        rd_busy_left <= $urandom_range(0, 40);
        salt_valid[cfg_frame_num] = 1'b0;
      end else if (rd_busy_left > 0) begin
        rd_busy_left <= rd_busy_left - 1;
      end

      if (frame.flush) begin
        mode = next_mode;
        stall_at = (mode == M_STALL) ? next_stall_at : -1;
        salt = $urandom;
        producer_frame = frame.frame;
        salt_table[frame.frame] = salt;
        salt_valid[frame.frame] = 1'b1;
        start_mark = (mode == M_LATE) ? sof_count : (mode == M_LATE_EDGE) ? edge_count : 0;
        producing  <= 1'b1;
        quad_idx   <= 0;
        stale_left <= (mode == M_STALE) ? 3 : (mode == M_NO_SOF) ? 1 : 0;
        late_wait  <= (mode == M_LATE || mode == M_LATE_EDGE) ? 1 : 0;
      end else if (frame.abort) begin
        producing <= 1'b0;
      end else if (producing) begin
        if (late_wait > 0) begin
          if (mode == M_LATE && sof_count != start_mark) late_wait <= 0;
          if (mode == M_LATE_EDGE && edge_count != start_mark) late_wait <= 0;
        end
        if (out.valid && out.ready) begin
          if (stale_left > 0) begin
            stale_left <= stale_left - 1;
          end else begin
            quad_idx <= quad_idx + 1;
          end
        end
      end

      if (underflow) underflow_pulses++;
      if (cnt_substituted) substituted_pulses++;
      if (ctrl_evt[IRQ_POSE_OVERRUN]) begin
        overrun_events++;
        if (!frame.abort || in_frame) fail("pose overrun did not abort the frame");
      end
      if (frame.flush && frame.rd_busy) fail("flush while a read is in flight");
      if (ctrl_evt[IRQ_UNDERFLOW]) underflow_events++;
    end
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================
  task automatic wait_frame_start();
    int count;
    count = frame_count;
    wait (frame_count != count);
  endtask

  task automatic wait_line(int line);
    @(posedge clk_disp);
    while (!(tracking && vpos == line && hpos == 5)) @(posedge clk_disp);
  endtask

  task automatic check_record(int n, string what, int underflow_lo, int underflow_hi,
                              bit expect_streamed = 1'b1);
    record_t r;
    r = records[n];
    if (r.streamed != expect_streamed) begin
      fail($sformatf(
           "%s: frame %0d streamed %0d, expected %0d", what, n, r.streamed, expect_streamed));
    end else if (expect_streamed && !r.interrupted) begin
      if (r.valid_count != FrameQuads) begin
        fail($sformatf("%s: frame %0d had %0d quads", what, n, r.valid_count));
      end
      if (r.underflow_at < underflow_lo || r.underflow_at > underflow_hi) begin
        fail($sformatf(
             "%s: frame %0d underflow at %0d, expected %0d to %0d",
             what,
             n,
             r.underflow_at,
             underflow_lo,
             underflow_hi
             ));
      end
    end
    $display("%0t tb_out_fifo: frame %0d (%s) number %0d streamed %0d underflow at %0d", $time, n,
             what, r.frame_num, r.streamed, r.underflow_at);
  endtask

  // Run one frame in the given mode and check it once the next one starts
  task automatic run_frame(mode_e run_mode, string what, int underflow_lo, int underflow_hi,
                           int stall = -1);
    int n;
    next_mode     = run_mode;
    next_stall_at = stall;
    n             = frame_count - 1;
    wait_frame_start();
    check_record(n, what, underflow_lo, underflow_hi);
  endtask

  // Underflow pulses and substituted quads seen by the core against the stream
  task automatic check_counts(string what);
    repeat (60) @(posedge clk_core);
    if (underflow_pulses != stream_underflows) begin
      fail($sformatf(
           "%s: %0d underflow pulses, %0d underflows on the stream",
           what,
           underflow_pulses,
           stream_underflows
           ));
    end
    if (substituted_pulses != fallback_clocks) begin
      fail($sformatf(
           "%s: %0d substituted quads counted, %0d on the stream",
           what,
           substituted_pulses,
           fallback_clocks
           ));
    end
    $display("%0t tb_out_fifo: %s: %0d underflows, %0d substituted quads", $time, what,
             stream_underflows, fallback_clocks);
    underflow_pulses   = 0;
    stream_underflows  = 0;
    substituted_pulses = 0;
    fallback_clocks    = 0;
  endtask

  task automatic program_timing(int lead);
    latch_lead = lead;
    disp_cfg = '{
        hact: OUT_QX_W'(Hact),
        htot: HTOT_W'(Htot),
        vact: OUT_Y_W'(Vact),
        vtot: VTOT_W'(Vtot),
        latch_lead: LEAD_W'(lead)
    };
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    int n;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_core_n = 1'b0;
    rst_disp_n = 1'b0;
    program_timing(100);
    repeat (12) @(posedge clk_disp);
    rst_core_n <= 1'b1;
    rst_disp_n <= 1'b1;
    repeat (20) @(posedge clk_core);
    @(posedge clk_core);
    eye_en  <= 1'b1;
    disp_en <= 1'b1;

    // First frame start, then normal frames
    wait_frame_start();
    run_frame(M_NORMAL, "normal", -1, -1);
    run_frame(M_NORMAL, "normal", -1, -1);
    run_frame(M_LATE, "late first quad", 0, 0);
    run_frame(M_NORMAL, "after late", -1, -1);
    run_frame(M_STALL, "mid-line stall", 21 * Hact + 37, 21 * Hact + 37, 21 * Hact + 37);
    run_frame(M_NORMAL, "after stall", -1, -1);
    run_frame(M_STALE, "stale entries", -1, -1);
    run_frame(M_NO_SOF, "head without start of frame", 0, 0);
    run_frame(M_NORMAL, "after missing start", -1, -1);
    run_frame(M_LATE_EDGE, "start entry at the edge", -1, 0);
    run_frame(M_NORMAL, "after edge", -1, -1);

    // Disable after the start entry is queued, enable again in mid-frame
    next_mode = M_DISABLE;
    n         = frame_count - 1;
    @(posedge clk_core iff frame.flush);
    @(posedge clk_core iff quad_idx > 16);
    eye_en <= 1'b0;
    repeat (100) @(posedge clk_core);
    eye_en <= 1'b1;
    wait_frame_start();
    check_record(n, "disabled in mid-frame", 17, FrameQuads - 1);
    run_frame(M_NORMAL, "after disable", -1, -1);

    // Eye enabled just after the display frame start, so the display keeps
    // it idle while the core runs and stalls into a pose overrun
    n = frame_count - 1;
    @(posedge clk_core iff frame.flush);
    @(posedge clk_core iff frame.coord_done);
    eye_en <= 1'b0;
    next_mode     = M_STALL;
    next_stall_at = 3 * Hact;
    wait_frame_start();
    @(posedge clk_core);
    eye_en <= 1'b1;
    check_record(n, "before overrun", -1, -1);
    @(posedge clk_core iff frame.flush);
    @(posedge clk_core);
    next_mode = M_NORMAL;
    n         = frame_count - 1;
    wait_frame_start();
    check_record(n, "pose overrun", -1, -1, 1'b0);
    if (overrun_events != 1) fail($sformatf("%0d pose overrun events", overrun_events));
    run_frame(M_NORMAL, "after overrun", -1, -1);
    check_counts("before the core reset");

    // Core reset alone in mid-frame. The timing must see DISP_EN low
    // within 4 display clocks and stop at once.
    n = frame_count - 1;
    wait_line(Blank + 40);
    @(posedge clk_core);
    records[$].interrupted = 1'b1;
    rst_core_n <= 1'b0;
    @(posedge clk_core);
    #1;
    count = 0;
    while (u_timing.running) begin
      @(posedge clk_disp);
      #1 count++;
    end
    if (count > 4) fail($sformatf("timing stopped %0d display clocks after DISP_EN", count));
    repeat (2) @(posedge clk_disp);
    #1 if (stream.valid) fail("stream valid after the timing stopped");
    repeat (10) @(posedge clk_core);
    rst_core_n <= 1'b1;
    repeat (300) @(posedge clk_core);
    if (stream.valid) fail("stream valid while DISP_EN is clear");
    underflow_pulses   = 0;
    stream_underflows  = 0;
    substituted_pulses = 0;
    fallback_clocks    = 0;
    eye_en  <= 1'b1;
    disp_en <= 1'b1;
    wait_frame_start();
    check_record(n, "core reset", -1, -1);
    run_frame(M_NORMAL, "after core reset", -1, -1);
    run_frame(M_NORMAL, "after core reset", -1, -1);
    check_counts("before the display reset");

    // Display reset alone in mid-frame
    n = frame_count - 1;
    count = underflow_events;
    wait_line(Blank + 50);
    rst_disp_n <= 1'b0;
    records[$].interrupted = 1'b1;
    repeat (12) @(posedge clk_disp);
    rst_disp_n <= 1'b1;
    @(posedge clk_disp);
    #1;
    if (stream.valid || disp.running) fail("stream or timing active after the display reset");
    underflow_pulses   = 0;
    stream_underflows  = 0;
    substituted_pulses = 0;
    fallback_clocks    = 0;
    wait_frame_start();
    if (records[$].frame_num != 2'd0) fail("first frame after the display reset is not 0");
    if (underflow_events != count + 1) fail("display reset did not abort the eye");
    run_frame(M_NORMAL, "after display reset", -1, -1);
    run_frame(M_NORMAL, "after display reset", -1, -1);
    run_frame(M_LATE, "late after display reset", 0, 0);
    run_frame(M_NORMAL, "after late", -1, -1);
    check_counts("after the display reset");

    // Frame number brought round in mid-frame by four quick restarts, while
    // the FIFO is still full of the interrupted frame. Those quads carry the
    // current number again, so the frame must underflow at its first quad
    // rather than show them, and the next frame must stream cleanly.
    n = frame_count - 1;
    wait_line(Blank + 20);
    @(posedge clk_core iff u_fifo.wcount > 400);
    records[$].interrupted = 1'b1;
    for (int i = 0; i < 4; i++) begin
      @(posedge clk_core);
      disp_en <= 1'b0;
      @(posedge clk_disp iff !disp.running);
      @(posedge clk_core);
      disp_en <= 1'b1;
      wait_frame_start();
      if (i < 3) records[$].interrupted = 1'b1;
    end
    count = frame_count - 1;
    if (records[count].frame_num != records[n].frame_num) begin
      fail("frame number did not come round");
    end
    #1;
    if (u_fifo.wcount < 256) begin
      fail($sformatf("only %0d quads left when the number came round", u_fifo.wcount));
    end
    wait_frame_start();
    check_record(count, "number come round", 0, 0);
    run_frame(M_NORMAL, "after the number came round", -1, -1);
    run_frame(M_NORMAL, "after the number came round", -1, -1);
    check_counts("after the number came round");

    // Other latch leads. A lead of one clock is shorter than the event
    // crossing, so every such frame underflows at its first quad.
    for (int i = 0; i < 3; i++) begin
      int leads[3];
      int late [3];
      leads = '{Htot, 1, 2 * Htot};
      late  = '{-1, 0, -1};
      @(posedge clk_core);
      disp_en <= 1'b0;
      repeat (40) @(posedge clk_core);
      program_timing(leads[i]);
      repeat (4) @(posedge clk_core);
      disp_en <= 1'b1;
      wait_frame_start();
      run_frame(M_NORMAL, $sformatf("lead %0d", leads[i]), late[i], late[i]);
      run_frame(M_NORMAL, $sformatf("lead %0d", leads[i]), late[i], late[i]);
    end
    check_counts("end");

    if (errors == 0) begin
      $display("tb_out_fifo: PASS");
    end else begin
      $fatal(1, "tb_out_fifo: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
