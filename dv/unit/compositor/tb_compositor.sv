// ============================================================================
// tb_compositor.sv : compositor against an independent blend and dither
// ============================================================================

module tb_compositor;
  import pa_pkg::*;

  // ==========================================================================
  // Clock, reset and harness
  // ==========================================================================
  localparam longint WatchdogCycles = 200_000;

  logic clk;
  logic rst_n;
  logic cnt_quad_out;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  pa_frame_if frame_if ();
  pa_pix_if pix_if ();
  pa_layer_if layer_if ();
  pa_out_if out_if ();

  eye_cfg_t cfg;

  pa_compositor dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame       (frame_if),
      .cfg         (cfg),
      .pix_in      (pix_if),
      .layers      (layer_if),
      .out         (out_if),
      .cnt_quad_out(cnt_quad_out)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  typedef rgba_t [QUAD_PIX-1:0] layer_quad_t;

  samp_quad_t  pix_queue        [         $];
  layer_quad_t layer_queue      [NUM_LAYERS] [$];
  bit          layer_err_queue  [NUM_LAYERS] [$];
  out_quad_t   expect_queue     [         $];

  int          hact;
  int          vact;
  int          pix_percent;
  int          layer_percent;
  int          ready_percent;
  bit          silent;
  longint      cycle;
  longint      quads_out;
  longint      counted;
  longint      layer_quads_used;
  longint      errors;
  longint      abort_base;

  // ==========================================================================
  // Reference: premultiplied blend and ordered dither
  // ==========================================================================
  function automatic int blend(int c, int l, int a);
    int a_prime = a + a / 512;
    int v = 16 * l + (c * (1024 - a_prime) + 512) / 1024;
    return (v > 16383) ? 16383 : v;
  endfunction

  function automatic int dither(int c, int x, int y, int mode);
    int bayer[4][4] = '{'{0, 8, 2, 10}, '{12, 4, 14, 6}, '{3, 11, 1, 9}, '{15, 7, 13, 5}};
    int d = bayer[y%4][x%4];
    int o;
    case (mode)
      1: begin
        o = (c + 4 * d) / 64;
        o = 4 * ((o > 255) ? 255 : o);
      end
      2: begin
        o = (c + 16 * d) / 256;
        o = 16 * ((o > 63) ? 63 : o);
      end
      default: begin
        o = (c + d) / 16;
        o = (o > 1023) ? 1023 : o;
      end
    endcase
    return o;
  endfunction

  function automatic bit covers(int l, int qx, int y);
    return cfg.layer[l].en && qx >= int'(cfg.layer[l].qx0)
        && qx < int'(cfg.layer[l].qx0) + int'(cfg.layer[l].qw)
        && y >= int'(cfg.layer[l].y0) && y < int'(cfg.layer[l].y0) + int'(cfg.layer[l].h);
  endfunction

  function automatic int pick_channel();
    int r = int'($urandom % 10);
    if (r == 0) return 0;
    if (r == 1) return 16368;
    if (r == 2) return 16383;
    return int'($urandom % 16384);
  endfunction

  // Builds the frame's input and layer streams and the expected output.
  task automatic build_frame(logic [FRAME_NUM_W-1:0] frame_num);
    for (int y = 0; y < vact; y++) begin
      for (int qx = 0; qx < hact; qx++) begin
        samp_quad_t  q;
        out_quad_t   e;
        layer_quad_t lq  [NUM_LAYERS];
        bit          lerr[NUM_LAYERS];
        q = '0;
        q.frame = frame_num;
        q.line = OUT_Y_W'(y);
        q.qx = OUT_QX_W'(qx);
        q.sof = (y == 0 && qx == 0);
        q.eol = (qx == hact - 1);
        for (int l = 0; l < NUM_LAYERS; l++) begin
          lerr[l] = ($urandom % 16) == 0;
          for (int k = 0; k < QUAD_PIX; k++) begin
            int a = int'($urandom % 1024);
            if (($urandom % 6) == 0) a = 1023;
            if (($urandom % 6) == 0) a = 0;
            lq[l][k].a = ch_t'(a);
            lq[l][k].r = ch_t'($urandom % (a + 1));
            lq[l][k].g = ch_t'($urandom % (a + 1));
            lq[l][k].b = ch_t'($urandom % (a + 1));
            if (($urandom % 8) == 0) lq[l][k].r = 10'd1023;
          end
          if (covers(l, qx, y)) begin
            layer_queue[l].push_back(lq[l]);
            layer_err_queue[l].push_back(lerr[l]);
          end
        end
        e.frame = frame_num;
        e.sof   = q.sof;
        e.eol   = q.eol;
        for (int k = 0; k < QUAD_PIX; k++) begin
          int c[NUM_CH];
          for (int ch = 0; ch < NUM_CH; ch++) begin
            c[ch] = pick_channel();
            q.pix[k][ch] = sch_t'(c[ch]);
          end
          for (int l = 0; l < NUM_LAYERS; l++) begin
            if (covers(l, qx, y)) begin
              int lr = lerr[l] ? 0 : int'(lq[l][k].r);
              int lg = lerr[l] ? 0 : int'(lq[l][k].g);
              int lb = lerr[l] ? 0 : int'(lq[l][k].b);
              int la = lerr[l] ? 0 : int'(lq[l][k].a);
              c[0] = blend(c[0], lr, la);
              c[1] = blend(c[1], lg, la);
              c[2] = blend(c[2], lb, la);
            end
          end
          e.pix[k].r = ch_t'(dither(c[0], 4 * qx + k, y, int'(cfg.dither)));
          e.pix[k].g = ch_t'(dither(c[1], 4 * qx + k, y, int'(cfg.dither)));
          e.pix[k].b = ch_t'(dither(c[2], 4 * qx + k, y, int'(cfg.dither)));
        end
        pix_queue.push_back(q);
        expect_queue.push_back(e);
      end
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================
  // Valid is held once raised, as the sampler and the layer FIFOs do.
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pix_if.valid   <= 1'b0;
      layer_if.valid <= '0;
      out_if.ready   <= 1'b0;
    end else begin
      if (pix_if.valid && pix_if.ready) begin
        void'(pix_queue.pop_front());
      end
      if (!pix_if.valid || pix_if.ready) begin
        pix_if.valid <= (pix_queue.size() > 0) && (($urandom % 100) < pix_percent);
      end
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (layer_if.valid[l] && layer_if.ready[l]) begin
          void'(layer_queue[l].pop_front());
          void'(layer_err_queue[l].pop_front());
          layer_quads_used++;
        end
        if (!layer_if.valid[l] || layer_if.ready[l]) begin
          layer_if.valid[l] <= (layer_queue[l].size() > 0) && (($urandom % 100) < layer_percent);
        end
      end
      out_if.ready <= ($urandom % 100) < ready_percent;
    end
  end

  always_comb begin
    pix_if.data = (pix_queue.size() > 0) ? pix_queue[0] : '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_if.data[l] = (layer_queue[l].size() > 0) ? layer_queue[l][0] : '0;
      layer_if.err[l]  = (layer_err_queue[l].size() > 0) ? layer_err_queue[l][0] : 1'b0;
    end
  end

  // ==========================================================================
  // Output check
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && cnt_quad_out) begin
      counted++;
    end
    if (rst_n && out_if.valid && silent) begin
      $display("ERROR: output valid after abort");
      errors++;
    end
    if (rst_n && out_if.valid && out_if.ready) begin
      quads_out++;
      if (expect_queue.size() == 0) begin
        $display("ERROR: unexpected output quad");
        errors++;
      end else begin
        out_quad_t e;
        e = expect_queue.pop_front();
        if (out_if.data != e) begin
          if (errors < 20) begin
            $display("ERROR quad %0d: got %h expected %h", quads_out, out_if.data, e);
          end
          errors++;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic flush_frame();
    @(negedge clk);
    frame_if.flush = 1'b1;
    frame_if.abort = 1'b0;
    @(negedge clk);
    frame_if.flush = 1'b0;
    frame_if.run   = 1'b1;
  endtask

  task automatic run_frame(string name, logic [FRAME_NUM_W-1:0] frame_num);
    longint start;
    longint expected;
    flush_frame();
    build_frame(frame_num);
    expected = quads_out + longint'(hact) * longint'(vact);
    start = cycle;
    while (quads_out < expected) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) begin
        $display("ERROR watchdog: %s stuck at %0d of %0d", name, quads_out, expected);
        $fatal(1, "watchdog");
      end
    end
    repeat (20) @(posedge clk);
    if (layer_queue[0].size() != 0 || layer_queue[1].size() != 0 || layer_queue[2].size() != 0) begin
      $display("ERROR: %s left layer quads unused", name);
      errors++;
    end
    $display("frame %-14s %0d x %0d quads, dither %0d, layers %b, out %0d", name, hact, vact,
             cfg.dither, {cfg.layer[2].en, cfg.layer[1].en, cfg.layer[0].en}, quads_out);
  endtask

  task automatic random_layers(bit enable_all);
    for (int l = 0; l < NUM_LAYERS; l++) begin
      cfg.layer[l] = '0;
      cfg.layer[l].en = enable_all || (($urandom % 2) == 0);
      cfg.layer[l].qx0 = OUT_QX_W'($urandom % hact);
      cfg.layer[l].qw = OUT_QX_W'(1 + $urandom % (hact - int'(cfg.layer[l].qx0)));
      cfg.layer[l].y0 = OUT_Y_W'($urandom % vact);
      cfg.layer[l].h = OUT_Y_W'(1 + $urandom % (vact - int'(cfg.layer[l].y0)));
    end
  endtask

  initial begin
    void'($urandom(32'h0c0f_fee5));
    rst_n = 1'b0;
    cycle = 0;
    quads_out = 0;
    counted = 0;
    layer_quads_used = 0;
    errors = 0;
    silent = 1'b0;
    cfg = '0;
    hact = 40;
    vact = 24;
    pix_percent = 100;
    layer_percent = 100;
    ready_percent = 100;
    frame_if.flush = 1'b0;
    frame_if.run = 1'b0;
    frame_if.abort = 1'b0;
    frame_if.frame = '0;
    frame_if.slices_latched = '0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Layers off: the layer port must never be waited on
    cfg.dither = DITHER_10;
    run_frame("no-layers", 2'd1);

    for (int mode = 0; mode < 4; mode++) begin
      cfg.dither = dither_e'(mode);
      random_layers(1'b1);
      pix_percent   = 70;
      layer_percent = 60;
      ready_percent = 75;
      run_frame("all-layers", 2'(mode));
    end

    for (int pass = 0; pass < 8; pass++) begin
      hact = 5 + int'($urandom % 60);
      vact = 3 + int'($urandom % 30);
      cfg.dither = dither_e'($urandom % 4);
      random_layers(1'b0);
      pix_percent   = 40 + int'($urandom % 60);
      layer_percent = 30 + int'($urandom % 70);
      ready_percent = 30 + int'($urandom % 70);
      run_frame("random", 2'(pass));
    end

    // Abort with quads in the pipeline and the skid FIFO
    hact = 16;
    vact = 16;
    random_layers(1'b1);
    ready_percent = 20;
    pix_percent   = 100;
    flush_frame();
    build_frame(2'd3);
    abort_base = quads_out;
    while (quads_out < abort_base + 40) @(posedge clk);
    repeat (5) @(posedge clk);
    @(negedge clk);
    frame_if.abort = 1'b1;
    silent = 1'b1;
    repeat (300) @(posedge clk);
    $display("abort after %0d quads of the frame, %0d expected quads dropped",
             quads_out - abort_base, expect_queue.size());
    if (expect_queue.size() == 0) begin
      $display("ERROR: abort came after the whole frame");
      errors++;
    end
    pix_queue.delete();
    expect_queue.delete();
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layer_queue[l].delete();
      layer_err_queue[l].delete();
    end
    repeat (10) @(posedge clk);
    @(negedge clk);
    silent = 1'b0;
    ready_percent = 90;
    run_frame("after-abort", 2'd3);

    if (counted != quads_out) begin
      $display("ERROR: cnt_quad_out counted %0d for %0d quads", counted, quads_out);
      errors++;
    end
    $display("quads checked %0d, layer quads used %0d, errors %0d", quads_out, layer_quads_used,
             errors);
    if (errors == 0 && quads_out > 0) begin
      $display("PASS tb_compositor");
    end else begin
      $fatal(1, "FAIL tb_compositor with %0d errors", errors);
    end
    $finish;
  end

endmodule
