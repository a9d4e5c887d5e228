// ============================================================================
// tb_cache.sv : tile cache and sampler testbench with filter model
// ============================================================================

module tb_cache;
  import pa_pkg::*;

  localparam int ClockHalf = 1562;
  localparam int RetireWidth = 22;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #(ClockHalf) clk = !clk;

  pa_frame_if frame ();
  pa_quad_if quad ();
  pa_pref_if pref ();
  pa_retire_if retire ();
  pa_fill_req_if fill_req ();
  pa_fill_done_if fill_done ();
  pa_pix_if pix ();
  pa_dbg_if dbg ();

  eye_cfg_t                 cfg;
  logic     [CNT_INC_W-1:0] cnt_lookup;
  logic     [CNT_INC_W-1:0] cnt_miss;
  logic     [CNT_INC_W-1:0] cnt_prefetch_fill;
  logic     [CNT_INC_W-1:0] cnt_pf_late;
  logic                     cnt_lookup_stall;
  logic                     cnt_ticket_wait;
  logic                     busy;

  pa_cache u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame            (frame),
      .cfg              (cfg),
      .quad_in          (quad),
      .pref             (pref),
      .retire           (retire),
      .retire_sampler   (retire),
      .fill_req         (fill_req),
      .fill_done        (fill_done),
      .pix_out          (pix),
      .dbg              (dbg),
      .cnt_lookup       (cnt_lookup),
      .cnt_miss         (cnt_miss),
      .cnt_prefetch_fill(cnt_prefetch_fill),
      .cnt_pf_late      (cnt_pf_late),
      .cnt_lookup_stall (cnt_lookup_stall),
      .cnt_ticket_wait  (cnt_ticket_wait),
      .busy             (busy)
  );

  // ==========================================================================
  // Run state
  // ==========================================================================
  longint cycle;
  longint watchdog_limit;
  int     errors;
  string  test_name;


  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR [%0d] %s: %s", cycle, test_name, msg);
    end
  endtask

  // ==========================================================================
  // Source image
  // ==========================================================================
  int src_w;
  int src_h;
  int image_seed;
  int error_mod;

  function automatic int mix(int value);
    int x;
    x = value;
    x = x ^ (x >>> 15);
    x = x * 32'h2c1b3c6d;
    x = x ^ (x >>> 12);
    x = x * 32'h297a2d39;
    x = x ^ (x >>> 15);
    return x;
  endfunction

  function automatic int texel(int ch, int x, int y);
    return mix(image_seed ^ (x * 7919) ^ (y * 104729) ^ (ch * 1299709)) & 1023;
  endfunction

  function automatic bit tile_failed(int tx, int ty);
    if (error_mod == 0) begin
      return 1'b0;
    end
    return ((mix(image_seed * 31 + tx * 613 + ty * 2477) & 32'h7fffffff) % error_mod) == 0;
  endfunction

  function automatic int color_channel(rgb_t color, int ch);
    return (ch == 0) ? int'(color.r) : (ch == 1) ? int'(color.g) : int'(color.b);
  endfunction

  // ==========================================================================
  // Filter model
  // ==========================================================================
  // Written from the filter definition: four taps per channel, clamp or
  // border color, fallback for failed tiles, F = floor((S + 128) / 256).
  function automatic int floor_div64(int value);
    return (value >= 0) ? value / 64 : -((-value + 63) / 64);
  endfunction

  function automatic void model_tap(int ch, int i, int j, output int value, output bit failed);
    failed = 1'b0;
    if (cfg.border_mode == BORDER_CLAMP) begin
      i = (i < 0) ? 0 : (i >= src_w) ? src_w - 1 : i;
      j = (j < 0) ? 0 : (j >= src_h) ? src_h - 1 : j;
    end else if (i < 0 || i >= src_w || j < 0 || j >= src_h) begin
      value = color_channel(cfg.border_color, ch);
      return;
    end
    if (tile_failed(i / 8, j / 8)) begin
      value  = color_channel(cfg.fallback_color, ch);
      failed = 1'b1;
    end else begin
      value = texel(ch, i, j);
    end
  endfunction

  function automatic samp_quad_t model_quad(quad_coord_t q);
    samp_quad_t out;
    out.frame = q.frame;
    out.line  = q.line;
    out.qx    = q.qx;
    out.sof   = q.sof;
    out.eol   = q.eol;
    for (int p = 0; p < QUAD_PIX; p++) begin
      out.err[p] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        if (q.oor[p]) begin
          out.pix[p][c] = sch_t'(16 * color_channel(cfg.border_color, c));
        end else begin
          int sx;
          int sy;
          int i0;
          int j0;
          int fx;
          int fy;
          int t[4];
          bit failed[4];
          longint s;
          sx = int'(q.coord[p][c].u);
          sy = int'(q.coord[p][c].v);
          i0 = floor_div64(sx);
          j0 = floor_div64(sy);
          fx = sx - 64 * i0;
          fy = sy - 64 * j0;
          model_tap(c, i0, j0, t[0], failed[0]);
          model_tap(c, i0 + 1, j0, t[1], failed[1]);
          model_tap(c, i0, j0 + 1, t[2], failed[2]);
          model_tap(c, i0 + 1, j0 + 1, t[3], failed[3]);
          s = longint'(t[0]) * (64 - fx) * (64 - fy) + longint'(t[1]) * fx * (64 - fy)
              + longint'(t[2]) * (64 - fx) * fy + longint'(t[3]) * fx * fy;
          out.pix[p][c] = sch_t'((s + 128) / 256);
          for (int k = 0; k < 4; k++) begin
            if (failed[k]) begin
              out.err[p] = 1'b1;
            end
          end
        end
      end
    end
    return out;
  endfunction

  // ==========================================================================
  // Geometry
  // ==========================================================================
  // Affine source position per channel: s = a x + b y + c, in pixels.
  real geo_ax[NUM_CH];
  real geo_bx[NUM_CH];
  real geo_cx[NUM_CH];
  real geo_ay[NUM_CH];
  real geo_by[NUM_CH];
  real geo_cy[NUM_CH];

  task automatic set_warp(real roll_deg, real scale, real out_cx, real out_cy, real src_cx,
                          real src_cy, real chroma);
    real pi;
    real co;
    real si;
    pi = 3.14159265358979;
    co = $cos(roll_deg * pi / 180.0) / scale;
    si = $sin(roll_deg * pi / 180.0) / scale;
    for (int c = 0; c < NUM_CH; c++) begin
      real k;
      k = 1.0 + chroma * (c - 1);
      geo_ax[c] = co * k;
      geo_bx[c] = si * k;
      geo_ay[c] = -si * k;
      geo_by[c] = co * k;
      geo_cx[c] = src_cx - k * (co * out_cx + si * out_cy) + 0.37 * chroma * 40.0 * (c - 1);
      geo_cy[c] = src_cy - k * (-si * out_cx + co * out_cy) - 0.21 * chroma * 40.0 * (c - 1);
    end
  endtask

  task automatic set_affine(real ax, real bx, real cx, real ay, real by, real cy);
    for (int c = 0; c < NUM_CH; c++) begin
      geo_ax[c] = ax;
      geo_bx[c] = bx;
      geo_cx[c] = cx + 0.3 * (c - 1);
      geo_ay[c] = ay;
      geo_by[c] = by;
      geo_cy[c] = cy - 0.2 * (c - 1);
    end
  endtask

  function automatic quad_coord_t make_quad(int frame_number, int line, int qx, int quads_per_line,
                                            bit first);
    quad_coord_t q;
    q.frame = FRAME_NUM_W'(frame_number);
    q.line  = OUT_Y_W'(line);
    q.qx    = OUT_QX_W'(qx);
    q.sof   = first;
    q.eol   = (qx == quads_per_line - 1);
    for (int p = 0; p < QUAD_PIX; p++) begin
      q.oor[p] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        real x;
        real y;
        longint u;
        longint v;
        x = real'(4 * qx + p);
        y = real'(line);
        u = longint'($floor(64.0 * (geo_ax[c] * x + geo_bx[c] * y + geo_cx[c])));
        v = longint'($floor(64.0 * (geo_ay[c] * x + geo_by[c] * y + geo_cy[c])));
        if (u < COORD_MIN || u >= COORD_LIMIT || v < COORD_MIN || v >= COORD_LIMIT) begin
          q.oor[p] = 1'b1;
        end
        q.coord[p][c].u = COORD_W'(u);
        q.coord[p][c].v = COORD_W'(v);
      end
    end
    return q;
  endfunction

  // Quad whose pixels all sample near one source point per channel
  function automatic quad_coord_t point_quad(int frame_number, int line, int qx, int px[NUM_CH],
                                             int py[NUM_CH]);
    quad_coord_t q;
    q.frame = FRAME_NUM_W'(frame_number);
    q.line  = OUT_Y_W'(line);
    q.qx    = OUT_QX_W'(qx);
    q.sof   = (line == 0) && (qx == 0);
    q.eol   = 1'b0;
    q.oor   = '0;
    for (int p = 0; p < QUAD_PIX; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        q.coord[p][c].u = COORD_W'(64 * px[c] + 17 * p + 5);
        q.coord[p][c].v = COORD_W'(64 * py[c] + 9 * p + 3);
      end
    end
    return q;
  endfunction

  // ==========================================================================
  // Quad source and scoreboard
  // ==========================================================================
  quad_coord_t quad_queue     [$];
  samp_quad_t  expect_queue   [$];
  int          quad_valid_pct;
  int          pix_ready_pct;
  longint      quads_in;
  longint      quads_out;
  longint      frame_quads;
  longint      first_accept;
  longint      last_accept;

  // A test that holds quads and sends no record out for StallLimit clocks
  // has hung. The limit is far above the longest wait of any test, and the
  // whole-run limit stays as a backstop.
  localparam longint StallLimit = 50_000;

  longint last_progress;
  longint last_out_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "tb_cache: watchdog expired at cycle %0d in %s", cycle, test_name);
    end
    // A test that holds the sampler output on purpose has not hung
    if (quads_out != last_out_count || (quad_queue.size() == 0 && expect_queue.size() == 0)
        || pix_ready_pct == 0) begin
      last_out_count <= quads_out;
      last_progress  <= cycle;
    end else if (cycle - last_progress > StallLimit) begin
      $fatal(1, "tb_cache: no record out for %0d clocks at cycle %0d in %s", StallLimit, cycle,
             test_name);
    end
  end

  bit offer_at_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_quads = 0;
      quad.valid <= offer_at_release && (quad_queue.size() > 0);
      if (quad_queue.size() > 0) begin
        quad.data <= quad_queue[0];
      end
      if (quad.ready || pix.valid || fill_req.valid) begin
        fail("cache port active in reset");
      end
    end else begin
      if (quad.valid && quad.ready) begin
        expect_queue.push_back(model_quad(quad.data));
        if (quads_in == 0) begin
          first_accept = cycle;
        end
        last_accept = cycle;
        quads_in++;
        frame_quads++;
        void'(quad_queue.pop_front());
      end
      if (quad_queue.size() > 0 && (($urandom % 100) < quad_valid_pct || (quad.valid && !quad.ready))) begin
        quad.valid <= 1'b1;
        quad.data  <= quad_queue[0];
      end else begin
        quad.valid <= 1'b0;
      end
    end
  end

  // A quad that was offered keeps being offered until taken
  always @(posedge clk) begin
    if (rst_n && !frame.abort && quad.valid && !quad.ready && quad_queue.size() == 0) begin
      fail("quad withdrawn");
    end
  end

  always @(posedge clk) begin
    pix.ready <= ($urandom % 100) < pix_ready_pct;
    if (rst_n && pix.valid && pix.ready) begin
      if (expect_queue.size() == 0) begin
        fail("pixel quad with nothing expected");
      end else begin
        samp_quad_t want;
        want = expect_queue.pop_front();
        quads_out++;
        if (pix.data !== want) begin
          string msg;
          msg = $sformatf("line %0d qx %0d: got err %b", pix.data.line, pix.data.qx, pix.data.err);
          for (int p = 0; p < QUAD_PIX; p++) begin
            for (int c = 0; c < NUM_CH; c++) begin
              if (pix.data.pix[p][c] !== want.pix[p][c]) begin
                msg = {
                  msg, $sformatf(" p%0d c%0d %0d/%0d", p, c, pix.data.pix[p][c], want.pix[p][c])
                };
              end
            end
          end
          msg = {
            msg,
            $sformatf(
                " want err %b line %0d qx %0d sof %b/%b eol %b/%b",
                want.err,
                want.line,
                want.qx,
                pix.data.sof,
                want.sof,
                pix.data.eol,
                want.eol
            )
          };
          fail(msg);
        end
      end
    end
  end

  // ==========================================================================
  // Fill source
  // ==========================================================================
  typedef struct {
    fill_req_t req;
    longint    due;
  } fill_job_t;

  fill_job_t write_queue    [$];
  fill_job_t done_queue     [$];
  int        fill_lat_min;
  int        fill_lat_max;
  int        fill_ready_pct;
  int        fill_gap;
  int        expect_ticket;
  int        fills_issued;
  int        fill_errors;
  int        fetch_count    [int];
  int        slot_tile      [int];
  bit        slot_done      [int];
  longint    last_write;
  logic      fill_hold;
  bit        drop_fills;
  int        held_ticket;

  function automatic int tile_key(int tx, int ty);
    return ty * 1024 + tx;
  endfunction

  // Set index of the specification: ((tile column >> 1) + tile row) mod 64
  function automatic int set_of(int tx, int ty);
    return ((tx >> 1) + ty) % CACHE_SETS;
  endfunction

  // Column of the tile of half `half` in row `row` that falls in set `set`
  function automatic int set_column(int set, int row, int half);
    return 2 * (((set - row) % CACHE_SETS + CACHE_SETS) % CACHE_SETS) + half;
  endfunction

  task automatic fill_reset();
    write_queue.delete();
    done_queue.delete();
    expect_ticket = 0;
    slot_tile.delete();
    slot_done.delete();
  endtask

  always @(posedge clk) begin
    fill_req.ready <= rst_n && !fill_hold && (($urandom % 100) < fill_ready_pct);
    fill_done.wr_valid <= 1'b0;
    fill_done.done_valid <= 1'b0;
    if (rst_n) begin
      if (fill_req.valid && fill_req.ready) begin
        fill_job_t job;
        fill_req_t r;
        r = fill_req.data;
        if (int'(r.ticket) != (expect_ticket & 16'hffff)) begin
          fail($sformatf("fill ticket %0d, expected %0d", r.ticket, expect_ticket));
        end
        if (int'(r.tx) * 8 >= src_w || int'(r.ty) * 8 >= src_h) begin
          fail($sformatf("fill of tile (%0d, %0d) outside the image", r.tx, r.ty));
        end
        if (int'(r.slot[SLOT_W-1]) != int'(r.tx[0])) begin
          fail($sformatf("tile column %0d placed in half %0d", r.tx, r.slot[SLOT_W-1]));
        end
        if (int'(r.slot[8:3]) != set_of(r.tx, r.ty)) begin
          fail($sformatf("tile (%0d, %0d) placed in set %0d", r.tx, r.ty, r.slot[8:3]));
        end
        expect_ticket++;
        fills_issued++;
        fetch_count[tile_key(r.tx, r.ty)]++;
        slot_tile[int'(r.slot)] = tile_key(r.tx, r.ty);
        slot_done[int'(r.slot)] = 1'b0;
        job.req = r;
        job.due = cycle + fill_lat_min + ($urandom % (fill_lat_max - fill_lat_min + 1));
        write_queue.push_back(job);
      end

      // A fill with ticket held_ticket is not written, and every later fill
      // waits behind it
      if (write_queue.size() > 0 && write_queue[0].due <= cycle && cycle - last_write >= fill_gap
          && int'(write_queue[0].req.ticket) != held_ticket) begin
        fill_job_t job;
        bit failed;
        job = write_queue.pop_front();
        failed = tile_failed(job.req.tx, job.req.ty);
        fill_done.wr_valid <= !drop_fills;
        fill_done.wr_slot  <= job.req.slot;
        for (int c = 0; c < NUM_CH; c++) begin
          for (int r = 0; r < TILE_DIM; r++) begin
            for (int k = 0; k < TILE_DIM; k++) begin
              fill_done.wr_data[c][r][k] <= failed ? CH_W'($urandom) :
                  CH_W'(texel(c, 8 * job.req.tx + k, 8 * job.req.ty + r));
            end
          end
        end
        last_write = cycle;
        job.due = cycle + 1 + ($urandom % 3);
        done_queue.push_back(job);
      end

      if (done_queue.size() > 0 && done_queue[0].due <= cycle) begin
        fill_job_t job;
        job = done_queue.pop_front();
        fill_done.done_valid  <= !drop_fills;
        fill_done.done_ticket <= job.req.ticket;
        fill_done.done_slot   <= job.req.slot;
        fill_done.done_err    <= tile_failed(job.req.tx, job.req.ty);
        if (tile_failed(job.req.tx, job.req.ty)) begin
          fill_errors++;
        end
        slot_done[int'(job.req.slot)] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Prefetch source
  // ==========================================================================
  typedef struct {
    int tx;
    int ty;
  } tile_pos_t;

  tile_pos_t pref_queue       [CACHE_HALVES][$];
  int        prefetches_taken;
  int        echo_tx;
  int        echo_ty;
  int        echo_pf_tx;
  int        echo_pf_ty;
  bit        echo_set;

  // Another tile of the same half and set: one column pair right and one
  // row up, or the reverse at the image edge
  function automatic tile_pos_t set_partner(int tx, int ty);
    tile_pos_t t;
    if (ty >= 1 && tx + 2 < src_w / 8) begin
      t.tx = tx + 2;
      t.ty = ty - 1;
    end else begin
      t.tx = tx - 2;
      t.ty = ty + 1;
    end
    return t;
  endfunction

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_pref
    always @(posedge clk) begin
      if (!rst_n) begin
        pref.tile_valid[h] <= 1'b0;
      end else begin
        if (pref.tile_valid[h] && pref.tile_ready[h]) begin
          void'(pref_queue[h].pop_front());
          prefetches_taken++;
        end
        // Offer a prefetch in the clock after a chosen demand lookup
        if (echo_tx >= 0 && echo_tx % 2 == h && u_dut.dir_port.req_valid[h]
            && u_dut.dir_port.req_ready[h] && int'(u_dut.dir_port.req_tx[h]) == echo_tx
            && int'(u_dut.dir_port.req_ty[h]) == echo_ty) begin
          tile_pos_t t;
          t.tx = echo_pf_tx;
          t.ty = echo_pf_ty;
          pref_queue[h].push_front(t);
          echo_tx = -1;
        end
        // Offer a prefetch of the same set in the clock after every demand lookup
        if (echo_set && u_dut.dir_port.req_valid[h] && u_dut.dir_port.req_ready[h]) begin
          tile_pos_t t;
          t = set_partner(int'(u_dut.dir_port.req_tx[h]), int'(u_dut.dir_port.req_ty[h]));
          if (set_of(t.tx, t.ty) != set_of(int'(u_dut.dir_port.req_tx[h]), int'(u_dut.dir_port.req_ty[h]))) begin
            fail($sformatf("partner (%0d, %0d) of (%0d, %0d) in another set", t.tx, t.ty,
                           u_dut.dir_port.req_tx[h], u_dut.dir_port.req_ty[h]));
          end
          pref_queue[h].push_front(t);
        end
        if (pref_queue[h].size() > 0) begin
          pref.tile_valid[h] <= 1'b1;
          pref.tile_tx[h]    <= TILE_X_W'(pref_queue[h][0].tx);
          pref.tile_ty[h]    <= TILE_Y_W'(pref_queue[h][0].ty);
        end else begin
          pref.tile_valid[h] <= 1'b0;
        end
      end
    end
  end

  assign pref.hdr_ready = 1'b1;

  task automatic prefetch(int tx, int ty);
    tile_pos_t t;
    t.tx = tx;
    t.ty = ty;
    pref_queue[tx%2].push_back(t);
  endtask

  // ==========================================================================
  // Dropped prefetch reports
  // ==========================================================================
  // A report names a tile of its own half, and its pin is 0 or the sequence
  // number of a quad already taken in the frame.
  typedef struct {
    int tx;
    int ty;
    int seq;
  } drop_report_t;

  drop_report_t drop_reports[CACHE_HALVES][$];
  longint       drops_seen;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_drop
    always @(posedge clk) begin
      if (rst_n && pref.tile_drop[h]) begin
        drop_report_t d;
        d.tx  = int'(pref.drop_tx[h]);
        d.ty  = int'(pref.drop_ty[h]);
        d.seq = int'(pref.drop_seq[h]);
        if (d.tx % 2 != h) begin
          fail($sformatf("drop of tile (%0d, %0d) reported by half %0d", d.tx, d.ty, h));
        end
        if (d.seq != 0 && longint'(d.seq) >= frame_quads) begin
          fail($sformatf(
               "drop of tile (%0d, %0d) reports pin %0d with %0d quads in the frame",
               d.tx,
               d.ty,
               d.seq,
               frame_quads
               ));
        end
        drop_reports[h].push_back(d);
        drops_seen++;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  longint count_lookup;
  longint count_miss;
  longint count_prefetch_fill;
  longint count_pf_late;
  longint count_lookup_stall;
  longint count_ticket_wait;

  always @(posedge clk) begin
    if (rst_n) begin
      count_lookup += longint'(cnt_lookup);
      count_miss += longint'(cnt_miss);
      count_prefetch_fill += longint'(cnt_prefetch_fill);
      count_pf_late += longint'(cnt_pf_late);
      count_lookup_stall += longint'(cnt_lookup_stall);
      count_ticket_wait += longint'(cnt_ticket_wait);
    end
  end

  // Demand requests taken by the directory, counted at its port
  longint demand_requests;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < CACHE_HALVES; h++) begin
        demand_requests += longint'(u_dut.dir_port.req_valid[h] && u_dut.dir_port.req_ready[h]);
      end
    end
  end

  // LOOKUPS counts every demand request and MISSES plus PREFETCH_FILLS every
  // fill, when no abort discarded a request
  task automatic check_counts();
    if (count_lookup != demand_requests) begin
      fail($sformatf("LOOKUPS counted %0d, %0d demand requests", count_lookup, demand_requests));
    end
    if (count_miss + count_prefetch_fill != longint'(fills_issued)) begin
      fail($sformatf(
           "MISSES %0d plus PREFETCH_FILLS %0d, %0d fills",
           count_miss,
           count_prefetch_fill,
           fills_issued
           ));
    end
    if (count_pf_late > count_lookup - count_miss) begin
      fail($sformatf(
           "PF_LATE %0d above the %0d demand hits", count_pf_late, count_lookup - count_miss));
    end
  endtask

  // Event counts of the cases each test must reach
  longint ev_merge;
  longint ev_hold;
  longint ev_forward;
  longint ev_no_victim;
  longint ev_fill_conflict;
  longint ev_drain;
  longint ev_split;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_events
    always @(posedge clk) begin
      if (rst_n) begin
        ev_merge += longint'(u_dut.u_dir.g_half[h].u_half.w_valid && u_dut.u_dir.g_half[h].u_half.merge
                             && u_dut.u_dir.g_half[h].u_half.do_hit);
        ev_hold += longint'(u_dut.u_dir.g_half[h].u_half.r_hold);
        ev_forward += longint'((u_dut.u_dir.g_half[h].u_half.do_alloc || u_dut.u_dir.g_half[h].u_half.do_hit)
                               && u_dut.u_dir.g_half[h].u_half.s_load
                               && u_dut.u_dir.g_half[h].u_half.w_set == u_dut.u_dir.g_half[h].u_half.s_set);
        ev_no_victim += longint'(u_dut.u_dir.g_half[h].u_half.no_victim);
        ev_drain += longint'(u_dut.u_lookup.drain[h]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      ev_fill_conflict += longint'(u_dut.u_sampler.head_valid && u_dut.u_sampler.ticket_ok
                                   && u_dut.u_sampler.conflict);
      ev_split += longint'(u_dut.u_lookup.pass.valid && u_dut.u_lookup.pass.ready
                           && u_dut.u_lookup.pass.data.rec.mask != 4'hf);
    end
  end

  task automatic clear_counts();
    count_lookup        = 0;
    count_miss          = 0;
    count_prefetch_fill = 0;
    count_pf_late       = 0;
    demand_requests     = 0;
    count_lookup_stall  = 0;
    count_ticket_wait   = 0;
    ev_merge            = 0;
    ev_hold             = 0;
    ev_forward          = 0;
    ev_no_victim        = 0;
    ev_fill_conflict    = 0;
    ev_drain            = 0;
    ev_split            = 0;
    ev_dbg_discard      = 0;
    ev_dbg_direct       = 0;
    fills_issued        = 0;
    fill_errors         = 0;
    prefetches_taken    = 0;
    drops_seen          = 0;
    quads_in            = 0;
    quads_out           = 0;
    fetch_count.delete();
    drop_reports[0].delete();
    drop_reports[1].delete();
  endtask

  // ==========================================================================
  // Debug reads
  // ==========================================================================
  // One requester process drives the debug port
  dbg_target_e                  dbg_want_target;
  int                           dbg_want_addr;
  logic        [AXI_DATA_W-1:0] dbg_got_data;
  logic                         dbg_got_err;
  event                         dbg_start;
  bit                           dbg_busy;

  always begin
    int waited;
    @(dbg_start);
    @(posedge clk);
    dbg.req_valid  <= 1'b1;
    dbg.req_target <= dbg_want_target;
    dbg.req_addr   <= DBG_ADDR_W'(dbg_want_addr);
    do begin
      @(posedge clk);
    end while (!dbg.req_ready);
    dbg.req_valid <= 1'b0;
    waited = 0;
    while (!dbg.rsp_valid && waited <= 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited > 2000) begin
      fail("debug read never answered");
      dbg_got_data = '0;
      dbg_got_err  = 1'b1;
    end else begin
      dbg_got_data = dbg.rsp_data;
      dbg_got_err  = dbg.rsp_err;
    end
    dbg_busy = 1'b0;
  end

  task automatic debug_read(dbg_target_e target, int addr, output logic [AXI_DATA_W-1:0] data,
                            output logic err);
    wait (!dbg_busy);
    dbg_want_target = target;
    dbg_want_addr   = addr;
    dbg_busy        = 1'b1;
    ->dbg_start;
    wait (!dbg_busy);
    data = dbg_got_data;
    err  = dbg_got_err;
  endtask

  // ==========================================================================
  // Frame control
  // ==========================================================================
  int frame_number;

  task automatic wait_idle(int limit);
    int quiet;
    quiet = 0;
    for (int k = 0; k < limit && quiet < 20; k++) begin
      @(posedge clk);
      if (quad_queue.size() == 0 && !quad.valid && expect_queue.size() == 0 && !busy
          && write_queue.size() == 0 && done_queue.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 20) begin
      fail($sformatf(
           "not idle: %0d quads queued, %0d expected, busy %b, %0d fills",
           quad_queue.size(),
           expect_queue.size(),
           busy,
           write_queue.size() + done_queue.size()
           ));
    end
  endtask

  task automatic start_frame();
    wait (write_queue.size() == 0 && done_queue.size() == 0);
    @(posedge clk);
    frame.flush <= 1'b1;
    frame.abort <= 1'b0;
    frame.run   <= 1'b0;
    @(posedge clk);
    frame.flush <= 1'b0;
    frame.run   <= 1'b1;
    fill_reset();
    frame_quads = 0;
    frame_number++;
  endtask

  task automatic set_source(int width, int height, bit border, int seed, int err_mod);
    src_w              = width;
    src_h              = height;
    image_seed         = seed;
    error_mod          = err_mod;
    cfg                = '0;
    cfg.src_w          = SRC_DIM_W'(width);
    cfg.src_h          = SRC_DIM_W'(height);
    cfg.border_mode    = border;
    cfg.border_color   = '{r: 10'd901, g: 10'd77, b: 10'd512};
    cfg.fallback_color = '{r: 10'd33, g: 10'd1000, b: 10'd250};
  endtask

  task automatic traffic(int fill_min, int fill_max, int ready_pct, int gap, int quad_pct,
                         int pix_pct);
    fill_lat_min   = fill_min;
    fill_lat_max   = fill_max;
    fill_ready_pct = ready_pct;
    fill_gap       = gap;
    quad_valid_pct = quad_pct;
    pix_ready_pct  = pix_pct;
  endtask

  // One generator process, so the quad arithmetic exists once
  int   gen_lines;
  int   gen_quads;
  int   gen_first;
  event gen_start;
  bit   gen_busy;

  always begin
    @(gen_start);
    for (int y = 0; y < gen_lines; y++) begin
      for (int qx = 0; qx < gen_quads; qx++) begin
        quad_queue.push_back(make_quad(
                             frame_number, gen_first + y, qx, gen_quads, (y == 0) && (qx == 0)));
      end
    end
    gen_busy = 1'b0;
  end

  task automatic queue_frame_region(int lines, int quads_per_line, int first_line);
    gen_lines = lines;
    gen_quads = quads_per_line;
    gen_first = first_line;
    gen_busy  = 1'b1;
    ->gen_start;
    wait (!gen_busy);
  endtask

  task automatic report(string name);
    $display("%s: quads %0d in, %0d out, fills %0d (errors %0d), prefetches %0d (dropped %0d)",
             name, quads_in, quads_out, fills_issued, fill_errors, prefetches_taken, drops_seen);
    $display(
        "%s: counters lookup %0d miss %0d prefetch_fill %0d pf_late %0d lookup_stall %0d ticket_wait %0d",
        name, count_lookup, count_miss, count_prefetch_fill, count_pf_late, count_lookup_stall,
        count_ticket_wait);
    $display(
        "%s: events merge %0d hold %0d forward %0d no_victim %0d drain %0d fill_conflict %0d split %0d",
        name, ev_merge, ev_hold, ev_forward, ev_no_victim, ev_drain, ev_fill_conflict, ev_split);
  endtask

  task automatic expect_event(string what, longint value);
    if (value == 0) begin
      fail($sformatf("case not reached: %s", what));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_cache_tests.svh"

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    watchdog_limit       = 3_000_000;
    errors               = 0;
    cycle                = 0;
    last_progress        = 0;
    last_out_count       = 0;
    frame_number         = 0;
    last_write           = 0;
    fill_hold            = 1'b0;
    offer_at_release     = 1'b0;
    drop_fills           = 1'b0;
    held_ticket          = -1;
    echo_tx              = -1;
    echo_set             = 1'b0;
    pair_watch           = 1'b0;
    wrap_tile            = -1;
    echo_pct             = 0;
    wb_active            = 1'b0;
    frame.flush          = 1'b0;
    frame.abort          = 1'b0;
    frame.run            = 1'b0;
    frame.frame          = '0;
    dbg.req_valid        = 1'b0;
    dbg_busy             = 1'b0;
    gen_busy             = 1'b0;
    fill_done.wr_valid   = 1'b0;
    fill_done.done_valid = 1'b0;
    set_source(256, 256, BORDER_CLAMP, 1, 0);
    traffic(10, 40, 100, 1, 100, 100);
    clear_counts();
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_tests(test_name);

    // End a failing run with $finish too, so that the coverage file is written
    if (errors == 0) begin
      $display("PASS tb_cache %s", test_name);
    end else begin
      $display("FAIL tb_cache %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
