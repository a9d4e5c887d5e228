// ============================================================================
// tb_cache_tests.svh : directed and random cases of the cache testbench
// ============================================================================

// ============================================================================
// Warped frames
// ============================================================================
task automatic test_warp();
  test_name = "warp";
  clear_counts();
  set_source(512, 512, BORDER_CLAMP, 11, 13);
  set_warp(10.0, 0.8, 128.0, 16.0, 256.0, 256.0, 0.004);
  traffic(10, 200, 70, 1, 90, 80);
  start_frame();
  queue_frame_region(32, 64, 0);
  wait_idle(200000);
  report("warp");
  check_counts();
  expect_event("fill write meeting a sampler read", ev_fill_conflict);
  expect_event("error tile", fill_errors);

  // Border mode with the image corner in view
  test_name = "warp_border";
  clear_counts();
  set_source(256, 256, BORDER_COLOR, 12, 11);
  set_warp(-7.0, 1.1, 128.0, 16.0, 40.0, 10.0, 0.01);
  traffic(5, 120, 80, 1, 100, 70);
  start_frame();
  queue_frame_region(32, 64, 0);
  wait_idle(200000);
  report("warp_border");
  check_counts();
endtask

// ============================================================================
// Three channels straddling four tiles each
// ============================================================================
task automatic test_straddle();
  quad_coord_t q;
  int          fetched;

  test_name = "straddle";
  clear_counts();
  set_source(256, 256, BORDER_CLAMP, 21, 0);
  traffic(30, 60, 100, 1, 100, 100);
  start_frame();
  q = make_quad(frame_number, 0, 0, 1, 1'b1);
  for (int p = 0; p < QUAD_PIX; p++) begin
    q.coord[p][CH_R].u = COORD_W'(64 * (37 + p) + 32);
    q.coord[p][CH_R].v = COORD_W'(64 * 47 + 16 * p);
    q.coord[p][CH_G].u = COORD_W'(64 * (53 + p) + 32);
    q.coord[p][CH_G].v = COORD_W'(64 * 55 + 10 * p);
    q.coord[p][CH_B].u = COORD_W'(64 * (13 + p) + 63);
    q.coord[p][CH_B].v = COORD_W'(64 * 63 + 60 - 15 * p);
  end
  quad_queue.push_back(q);
  wait_idle(5000);
  report("straddle");
  fetched = 0;
  foreach (fetch_count[key]) begin
    fetched++;
    if (fetch_count[key] != 1) begin
      fail($sformatf("tile %0d fetched %0d times", key, fetch_count[key]));
    end
  end
  if (fetched != 12) begin
    fail($sformatf("straddling quad fetched %0d tiles, expected 12", fetched));
  end

  // Random footprints, oversized windows, border mode and out-of-range pixels
  test_name = "scatter";
  clear_counts();
  set_source(128, 96, BORDER_COLOR, 22, 7);
  traffic(5, 80, 60, 1, 70, 60);
  start_frame();
  for (int k = 0; k < 600; k++) begin
    q = make_quad(frame_number, k / 32, k % 32, 32, k == 0);
    for (int p = 0; p < QUAD_PIX; p++) begin
      int base_u;
      int base_v;
      base_u   = 64 * (int'($urandom % 150) - 11);
      base_v   = 64 * (int'($urandom % 120) - 12);
      q.oor[p] = ($urandom % 13) == 0;
      for (int c = 0; c < NUM_CH; c++) begin
        q.coord[p][c].u = COORD_W'(base_u + int'($urandom % ((k % 3 == 0) ? 900 : 200)));
        q.coord[p][c].v = COORD_W'(base_v + int'($urandom % ((k % 3 == 0) ? 700 : 120)));
      end
    end
    quad_queue.push_back(q);
  end
  wait_idle(200000);
  report("scatter");
  check_counts();
  expect_event("split quad", ev_split);

  test_name = "scatter_clamp";
  clear_counts();
  cfg.border_mode = BORDER_CLAMP;
  start_frame();
  for (int k = 0; k < 300; k++) begin
    q = make_quad(frame_number, k / 32, k % 32, 32, k == 0);
    for (int p = 0; p < QUAD_PIX; p++) begin
      q.oor[p] = ($urandom % 17) == 0;
      for (int c = 0; c < NUM_CH; c++) begin
        q.coord[p][c].u = COORD_W'(64 * (int'($urandom % 160) - 16) + int'($urandom % 64));
        q.coord[p][c].v = COORD_W'(64 * (int'($urandom % 130) - 16) + int'($urandom % 64));
      end
    end
    quad_queue.push_back(q);
  end
  wait_idle(200000);
  report("scatter_clamp");
endtask

// ============================================================================
// Pinning and merging on pending tiles
// ============================================================================
// Demand requests for tiles whose prefetch fill the testbench has not yet
// completed, counted at the directory port
int  late_watch[int];
int  late_expected;
bit  late_pending[int];

always @(posedge clk) begin
  if (rst_n) begin
    if (fill_req.valid && fill_req.ready) begin
      late_pending[tile_key(fill_req.data.tx, fill_req.data.ty)] = 1'b1;
    end
    if (fill_done.done_valid && slot_tile.exists(int'(fill_done.done_slot))) begin
      late_pending[slot_tile[int'(fill_done.done_slot)]] = 1'b0;
    end
    for (int h = 0; h < CACHE_HALVES; h++) begin
      if (u_dut.dir_port.req_valid[h] && u_dut.dir_port.req_ready[h]) begin
        int key;
        key = tile_key(int'(u_dut.dir_port.req_tx[h]), int'(u_dut.dir_port.req_ty[h]));
        if (late_watch.exists(key) && late_pending.exists(key) && late_pending[key]) begin
          late_expected++;
        end
      end
    end
  end
end

task automatic test_merge();
  int px[NUM_CH];
  int py[NUM_CH];

  test_name = "merge";
  clear_counts();
  set_source(256, 256, BORDER_CLAMP, 31, 0);
  traffic(300, 400, 100, 1, 100, 100);
  start_frame();

  // Prefetched tiles still pending when demand reaches them
  late_watch.delete();
  late_pending.delete();
  late_expected = 0;
  for (int k = 0; k < 4; k++) begin
    prefetch(10, 10 + k);
    late_watch[tile_key(10, 10 + k)] = 1;
  end
  repeat (20) @(posedge clk);
  for (int k = 0; k < 40; k++) begin
    px = '{81 + (k % 3), 82, 83};
    py = '{81 + 8 * (k % 4), 90, 98};
    quad_queue.push_back(point_quad(frame_number, k / 8, k % 8, px, py));
  end
  wait_idle(20000);
  report("merge");
  check_counts();
  if (late_expected == 0 || count_pf_late != late_expected) begin
    fail($sformatf("PF_LATE counted %0d, %0d demand requests met a pending prefetch",
                   count_pf_late, late_expected));
  end
  foreach (fetch_count[key]) begin
    if (fetch_count[key] != 1) begin
      fail($sformatf("pending tile %0d fetched %0d times", key, fetch_count[key]));
    end
  end
endtask

// ============================================================================
// Demand and prefetch meeting in the allocation stage
// ============================================================================
int echo_pct;

always @(posedge clk) begin
  if (rst_n && echo_pct > 0) begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      if (u_dut.dir_port.req_valid[h] && u_dut.dir_port.req_ready[h] && ($urandom % 100) < echo_pct) begin
        int tx;
        int ty;
        tx = int'(u_dut.dir_port.req_tx[h]);
        ty = int'(u_dut.dir_port.req_ty[h]);
        case ($urandom % 3)
          0: prefetch(tx, ty);
          1: prefetch(tx, (ty + 1) % (src_h / 8));
          default: prefetch(tx, (ty + 5) % (src_h / 8));
        endcase
      end
    end
  end
end

// Clocks in which the read stage is held behind an allocation of the write
// stage in its set, by the kinds of the two requests. Each half is logged
// per clock and the log is read after the run. A request is a demand when
// the directory answers it in the clock after its write stage, and a
// prefetch otherwise.
localparam int PairAlloc  = 1;
localparam int PairHit    = 2;
localparam int PairHold   = 4;
localparam int PairAnswer = 8;
localparam int PairDrop   = 16;

bit     pair_watch;
int     pair_log         [longint];
int     pair_set         [longint];
longint pair_pf_behind_demand;
longint pair_demand_behind_pf;
longint pair_same_kind;

function automatic longint pair_key(longint clock, int half);
  return 2 * clock + half;
endfunction

function automatic bit pair_has(longint clock, int half, int bits);
  longint key;
  key = pair_key(clock, half);
  return pair_log.exists(key) && (pair_log[key] & bits) != 0;
endfunction

for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_pair
  always @(posedge clk) begin
    if (rst_n && pair_watch) begin
      int bits;
      bits = 0;
      if (u_dut.u_dir.g_half[h].u_half.do_alloc) bits |= PairAlloc;
      if (u_dut.u_dir.g_half[h].u_half.do_hit) bits |= PairHit;
      if (u_dut.u_dir.g_half[h].u_half.r_hold) bits |= PairHold;
      if (u_dut.dir_port.rsp_valid[h]) bits |= PairAnswer;
      if (pref.tile_drop[h]) bits |= PairDrop;
      if (bits != 0) begin
        pair_log[pair_key(cycle, h)] = bits;
      end
      if (u_dut.u_dir.g_half[h].u_half.w_valid) begin
        pair_set[pair_key(cycle, h)] = int'(u_dut.u_dir.g_half[h].u_half.w_set);
      end
    end
  end
end

task automatic pair_start();
  pair_log.delete();
  pair_set.delete();
  pair_watch = 1'b1;
endtask

// The held request is the next one to leave the write stage after the
// allocation, by a hit, an allocation, an answer or a drop report
task automatic pair_count();
  pair_watch            = 1'b0;
  pair_pf_behind_demand = 0;
  pair_demand_behind_pf = 0;
  pair_same_kind        = 0;
  foreach (pair_log[key]) begin
    longint clock;
    longint alloc_at;
    longint next_at;
    int     half;
    bit     demand_ahead;
    bit     demand_held;
    if ((pair_log[key] & PairHold) == 0) begin
      continue;
    end
    clock    = key / 2;
    half     = int'(key % 2);
    alloc_at = -1;
    next_at  = -1;
    for (longint c = clock; c >= clock - 1 && alloc_at < 0; c--) begin
      if (pair_has(c, half, PairAlloc)) begin
        alloc_at = c;
      end
    end
    if (alloc_at < 0) begin
      fail($sformatf("half %0d held in clock %0d with no allocation in the write stage", half,
                     clock));
      continue;
    end
    for (longint c = alloc_at + 1; c <= alloc_at + 64 && next_at < 0; c++) begin
      if (pair_has(c, half, PairAlloc | PairHit) || pair_has(c + 1, half, PairAnswer | PairDrop)) begin
        next_at = c;
      end
    end
    if (next_at < 0) begin
      fail($sformatf("half %0d held in clock %0d, and no request followed the allocation", half,
                     clock));
      continue;
    end
    if (pair_set.exists(pair_key(next_at, half))
        && pair_set[pair_key(next_at, half)] != pair_set[pair_key(alloc_at, half)]) begin
      fail($sformatf("half %0d held in clock %0d behind an allocation in set %0d, but in set %0d",
                     half, clock, pair_set[pair_key(alloc_at, half)],
                     pair_set[pair_key(next_at, half)]));
    end
    demand_ahead = pair_has(alloc_at + 1, half, PairAnswer);
    demand_held  = pair_has(next_at + 1, half, PairAnswer);
    if (demand_ahead && !demand_held) begin
      pair_pf_behind_demand++;
    end else if (!demand_ahead && demand_held) begin
      pair_demand_behind_pf++;
    end else begin
      pair_same_kind++;
    end
  end
  $display("%s: hold clocks, prefetch behind demand %0d, demand behind prefetch %0d, same kind %0d",
           test_name, pair_pf_behind_demand, pair_demand_behind_pf, pair_same_kind);
endtask

task automatic test_demand_prefetch();
  test_name = "demand_prefetch";
  clear_counts();
  set_source(512, 512, BORDER_CLAMP, 41, 17);
  set_warp(4.0, 0.9, 128.0, 16.0, 300.0, 200.0, 0.003);
  traffic(20, 150, 90, 1, 100, 90);
  echo_pct = 70;
  start_frame();
  pair_start();
  queue_frame_region(24, 64, 0);
  // Prefetch ahead along the same rows
  for (int k = 0; k < 200; k++) begin
    prefetch(20 + (k % 40), 20 + k / 40);
  end
  wait_idle(200000);
  echo_pct = 0;
  wait (pref_queue[0].size() == 0 && pref_queue[1].size() == 0);
  wait_idle(20000);
  report("demand_prefetch");
  pair_count();
  check_counts();
  expect_event("demand and prefetch merged in flight", ev_merge);
  expect_event("lookup held behind an allocation in its set", ev_hold);
  expect_event("write forwarded into the set being selected", ev_forward);
  expect_event("prefetch fill", count_prefetch_fill);

  // Demand D1, its prefetch P1 of the same set in the next clock, then
  // demand D2 of that set. P1 waits behind the allocation of D1, and D2
  // behind that of P1. Quads go in every other clock, so that P1 finds
  // a free clock at the directory.
  test_name = "demand_prefetch_set";
  clear_counts();
  set_source(512, 512, BORDER_CLAMP, 42, 0);
  traffic(20, 60, 100, 1, 100, 100);
  start_frame();
  pair_start();
  echo_set = 1'b1;
  for (int g = 0; g < 24; g++) begin
    int tx;
    int ty;
    tx = 2 * (4 + (7 * g) % 24) + g % 2;
    ty = 8 + g;
    tile_quad(g, 0, '{tx, tx, tx}, '{ty, ty, ty});
    repeat (2) @(posedge clk);
    tile_quad(g, 1, '{tx + 4, tx + 4, tx + 4}, '{ty - 2, ty - 2, ty - 2});
    repeat (2) @(posedge clk);
  end
  wait_idle(20000);
  echo_set = 1'b0;
  wait (pref_queue[0].size() == 0 && pref_queue[1].size() == 0);
  wait_idle(20000);
  report(test_name);
  pair_count();
  check_counts();
  expect_event("prefetch held behind a demand allocation of its set", pair_pf_behind_demand);
  expect_event("demand held behind a prefetch allocation of its set", pair_demand_behind_pf);
  expect_event("prefetch fill", count_prefetch_fill);
endtask

// ============================================================================
// Prefetch limit before and after the first demand lookup
// ============================================================================
task automatic test_prefetch_cap();
  int px[NUM_CH];
  int py[NUM_CH];
  int taken;

  test_name = "prefetch_cap";
  clear_counts();
  set_source(2048, 2048, BORDER_CLAMP, 111, 0);
  traffic(10, 20, 100, 1, 100, 100);
  start_frame();

  // Before any demand lookup up to 768 slots may be prefetched
  for (int k = 0; k < 600; k++) begin
    prefetch(k % 256, k / 256);
  end
  wait (pref_queue[0].size() == 0 && pref_queue[1].size() == 0);
  wait_idle(20000);
  if (prefetches_taken != 600 || fills_issued != 600) begin
    fail($sformatf("%0d of 600 prefetches taken, %0d filled, before the first demand lookup",
                   prefetches_taken, fills_issued));
  end

  // After it the limit is 384, so no prefetch is taken while 600 are unreferenced
  px = '{8 * 200 + 2, 8 * 200 + 2, 8 * 200 + 2};
  py = '{8 * 100 + 2, 8 * 100 + 2, 8 * 100 + 2};
  quad_queue.push_back(point_quad(frame_number, 0, 0, px, py));
  wait_idle(20000);
  taken = prefetches_taken;
  for (int k = 0; k < 40; k++) begin
    prefetch(k % 256, 10 + k / 256);
  end
  repeat (500) @(posedge clk);
  if (prefetches_taken != taken) begin
    fail($sformatf("%0d prefetches taken above the limit after the first demand lookup",
                   prefetches_taken - taken));
  end
  pref_queue[0].delete();
  pref_queue[1].delete();
  repeat (5) @(posedge clk);
  report("prefetch_cap");
  check_counts();
endtask

// ============================================================================
// Full sets, pins and tiles held only by the recent-tile table
// ============================================================================
task automatic test_full_set();
  int px[NUM_CH];
  int py[NUM_CH];
  int held_key;
  int held_tx;

  test_name = "full_set";
  clear_counts();
  set_source(1024, 512, BORDER_CLAMP, 51, 19);
  traffic(20, 80, 100, 1, 100, 0);
  start_frame();

  // Every quad uses the tile of row 0 in set 63 of half 0 in red and the
  // tile of a new row of that set in green and blue, so the set overflows
  // while the red tile stays in the table.
  held_tx = set_column(63, 0, 0);
  for (int k = 0; k < 60; k++) begin
    int tx;
    tx = set_column(63, k + 1, 0);
    px = '{8 * held_tx + 1, 8 * tx + 2 + (k % 3), 8 * tx + 3};
    py = '{2, 8 * (k + 1) + 2, 8 * (k + 1) + 3};
    quad_queue.push_back(point_quad(frame_number, k / 16, k % 16, px, py));
  end
  repeat (3000) @(posedge clk);
  if (expect_queue.size() == 0) begin
    fail("no quad waiting behind the stopped sampler");
  end
  pix_ready_pct = 60;
  wait_idle(100000);
  report("full_set");
  expect_event("lookup found no victim", ev_no_victim);
  expect_event("table drained by a stalled lookup", ev_drain);
  check_counts();
  held_key = tile_key(held_tx, 0);
  if (fetch_count[held_key] != 1) begin
    fail($sformatf("held tile fetched %0d times", fetch_count[held_key]));
  end

  // Tiles of one set over two column blocks with a slow sampler and random
  // stalls
  test_name = "full_set_random";
  clear_counts();
  set_source(2048, 256, BORDER_CLAMP, 52, 9);
  traffic(5, 300, 80, 1, 100, 30);
  start_frame();
  for (int k = 0; k < 400; k++) begin
    int row[NUM_CH];
    for (int c = 0; c < NUM_CH; c++) begin
      row[c] = int'($urandom % 30);
      px[c]  = 8 * (set_column(2, row[c], 0) + 128 * int'($urandom % 2));
      py[c]  = 8 * row[c];
    end
    px = '{px[0] + int'($urandom % 8), px[1] + int'($urandom % 8), px[2] + 2};
    py = '{py[0], py[1] + 3, py[2] + 1};
    quad_queue.push_back(point_quad(frame_number, k / 16, k % 16, px, py));
  end
  wait_idle(300000);
  report("full_set_random");
endtask

// ============================================================================
// Debug reads of the store and the directory
// ============================================================================
task automatic check_debug_reads();
  logic [AXI_DATA_W-1:0] data;
  logic                  err;
  int                    checked;

  checked = 0;
  foreach (slot_tile[slot]) begin
    int tx;
    int ty;
    bit failed;
    if (!slot_done[slot] || checked >= 60) begin
      continue;
    end
    tx = slot_tile[slot] % 1024;
    ty = slot_tile[slot] / 1024;
    failed = tile_failed(tx, ty);
    debug_read(DBG_DIRECTORY, slot, data, err);
    if (err || data[1:0] != (failed ? 2'd3 : 2'd2) || int'(data[10:2]) != tx
        || int'(data[19:11]) != ty) begin
      fail($sformatf(
           "directory slot %0d reads %h, expected tile (%0d, %0d)", slot, data[63:0], tx, ty));
    end
    if (!failed) begin
      for (int plane = 0; plane < NUM_CH; plane++) begin
        for (int pair = 0; pair < 4; pair++) begin
          debug_read(DBG_TILE_STORE, (plane << 12) | (slot << 2) | pair, data, err);
          for (int r = 0; r < 2; r++) begin
            for (int c = 0; c < 8; c++) begin
              int want;
              want = texel(plane, 8 * tx + c, 8 * ty + 2 * pair + r);
              if (err || int'(data[10*(8*r+c)+:10]) != want) begin
                fail($sformatf(
                     "store slot %0d plane %0d pair %0d texel %0d: %0d, expected %0d",
                     slot,
                     plane,
                     pair,
                     8 * r + c,
                     data[10*(8*r+c)+:10],
                     want
                     ));
              end
            end
          end
        end
      end
    end
    checked++;
  end
  if (checked == 0) begin
    fail("no slot to read back");
  end
  debug_read(DBG_MEMORY, 0, data, err);
  if (!err) begin
    fail("memory target not refused");
  end
  debug_read(DBG_HDR_CACHE, 0, data, err);
  if (!err) begin
    fail("header target not refused");
  end
endtask

// Directory entries of completed fills, read while the frame may be held
longint ev_dbg_discard;
longint ev_dbg_direct;

always @(posedge clk) begin
  if (rst_n) begin
    ev_dbg_discard += longint'(u_dut.u_dir.dbg_queued && u_dut.u_dir.u_ctl.discard);
    ev_dbg_direct += longint'(u_dut.u_dir.g_half[0].u_half.dbg_direct
                              || u_dut.u_dir.g_half[1].u_half.dbg_direct);
  end
end

task automatic check_debug_reads_directory();
  logic [AXI_DATA_W-1:0] data;
  logic                  err;
  int                    checked;
  checked = 0;
  foreach (slot_tile[slot]) begin
    int tx;
    int ty;
    if (!slot_done[slot] || checked >= 40) begin
      continue;
    end
    tx = slot_tile[slot] % 1024;
    ty = slot_tile[slot] / 1024;
    debug_read(DBG_DIRECTORY, slot, data, err);
    if (err || data[1:0] != (tile_failed(tx, ty) ? 2'd3 : 2'd2) || int'(data[10:2]) != tx
        || int'(data[19:11]) != ty) begin
      fail($sformatf("directory slot %0d reads %h, expected tile (%0d, %0d)", slot, data[63:0],
                     tx, ty));
    end
    checked++;
  end
  if (checked == 0) begin
    fail("no slot to read back");
  end
endtask

task automatic test_debug();
  test_name = "debug";
  clear_counts();
  set_source(512, 256, BORDER_CLAMP, 61, 5);
  set_warp(2.0, 1.0, 128.0, 8.0, 200.0, 100.0, 0.0);
  traffic(10, 60, 100, 1, 100, 100);
  start_frame();
  queue_frame_region(16, 64, 0);
  // Reads stealing store cycles while the sampler runs
  fork
    begin
      logic [AXI_DATA_W-1:0] data;
      logic                  err;
      for (int k = 0; k < 40; k++) begin
        repeat ($urandom % 40) @(posedge clk);
        debug_read(($urandom % 2) ? DBG_TILE_STORE : DBG_DIRECTORY, $urandom % 4096, data, err);
        if (err) begin
          fail("cache debug read refused");
        end
      end
    end
  join
  wait_idle(100000);
  check_debug_reads();
  report("debug");
endtask

// ============================================================================
// Abort in mid-frame
// ============================================================================
task automatic test_abort();
  test_name = "abort";
  clear_counts();
  set_source(512, 512, BORDER_CLAMP, 71, 0);
  set_warp(10.0, 0.8, 128.0, 16.0, 256.0, 256.0, 0.004);
  traffic(20, 200, 80, 1, 100, 70);
  start_frame();
  queue_frame_region(32, 64, 0);
  repeat (2400) @(posedge clk);
  // Directory reads run back to back across the abort, so that one is
  // queued when the abort discards the queues
  fork
    begin
      logic [AXI_DATA_W-1:0] data;
      logic                  err;
      for (int k = 0; k < 60; k++) begin
        debug_read(DBG_DIRECTORY, (k * 37) % 1024, data, err);
        if (err) begin
          fail("directory read refused around the abort");
        end
      end
    end
    begin
      repeat (100) @(posedge clk);
      @(posedge clk iff u_dut.u_dir.dbg_queued);
      frame.abort <= 1'b1;
      frame.run   <= 1'b0;
      @(posedge clk);
      quad_queue.delete();
      @(posedge clk);
      expect_queue.delete();
    end
  join
  repeat (30) @(posedge clk);
  if (pix.valid || quad.ready) begin
    fail("cache active during abort");
  end
  wait (write_queue.size() == 0 && done_queue.size() == 0);
  repeat (10) @(posedge clk);
  expect_queue.delete();
  // The directory stays readable while the abort is held
  check_debug_reads_directory();
  expect_event("directory read discarded by the abort", ev_dbg_discard);
  expect_event("directory read served during the abort", ev_dbg_direct);

  // The next frame must come out exact
  test_name = "abort_next";
  clear_counts();
  set_warp(-3.0, 1.2, 128.0, 16.0, 200.0, 300.0, 0.002);
  start_frame();
  queue_frame_region(16, 64, 0);
  wait_idle(100000);
  report("abort_next");
endtask

// ============================================================================
// Reset in mid-traffic with a quad offered as it ends
// ============================================================================
task automatic test_reset();
  longint taken;
  test_name = "reset";
  clear_counts();
  set_source(512, 512, BORDER_CLAMP, 81, 23);
  set_warp(6.0, 0.9, 128.0, 16.0, 256.0, 256.0, 0.003);
  traffic(10, 100, 80, 1, 100, 80);
  start_frame();
  queue_frame_region(16, 64, 0);
  repeat (1500) @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  quad_queue.delete();
  repeat (2) @(posedge clk);
  expect_queue.delete();
  fill_reset();
  frame.run <= 1'b0;
  queue_frame_region(8, 64, 0);
  offer_at_release = 1'b1;
  repeat (8) @(posedge clk);
  if (quad.ready || pix.valid || fill_req.valid) begin
    fail("cache port active in reset");
  end
  taken = quads_in;
  rst_n     <= 1'b1;
  frame.run <= 1'b1;
  @(posedge clk);
  #1;
  if (quads_in != taken + 1) begin
    fail("quad not taken in the first clock after reset");
  end
  offer_at_release = 1'b0;
  wait_idle(100000);
  report("reset");
endtask

// ============================================================================
// A frame of more than 8,192 quads
// ============================================================================
task automatic test_frame();
  longint retired;

  test_name = "frame";
  clear_counts();
  set_source(512, 512, BORDER_CLAMP, 91, 29);
  set_warp(3.0, 1.0, 128.0, 80.0, 256.0, 256.0, 0.002);
  traffic(10, 120, 90, 1, 100, 90);
  start_frame();
  queue_frame_region(160, 64, 0);
  wait_idle(500000);
  retired = longint'(u_dut.retire.retired);
  report("frame");
  $display("frame: retire count %0d at the end of the frame", retired);
  if (retired <= 8192) begin
    fail($sformatf("frame retired only %0d quads", retired));
  end
endtask

// ============================================================================
// Rate
// ============================================================================
task automatic measure_rate(string name, int lines, int quads_per_line);
  real rate_cold;
  real rate_warm;
  test_name = name;
  clear_counts();
  start_frame();
  queue_frame_region(lines, quads_per_line, 0);
  wait_idle(200000);
  rate_cold = real'(quads_in) / real'(last_accept - first_accept + 1);
  report({name, "_cold"});
  clear_counts();
  queue_frame_region(lines, quads_per_line, 0);
  wait_idle(200000);
  rate_warm = real'(quads_in) / real'(last_accept - first_accept + 1);
  report({name, "_warm"});
  $display("RATE %s: %.3f quads per clock cold, %.3f warm (target 1.000)", name, rate_cold,
           rate_warm);
  if (rate_warm < 1.0) begin
    fail($sformatf("warm rate %.3f below one quad per clock", rate_warm));
  end
endtask

task automatic test_rate();
  set_source(512, 512, BORDER_CLAMP, 101, 0);
  set_warp(10.0, 0.8, 128.0, 8.0, 256.0, 256.0, 0.004);
  traffic(20, 60, 100, 1, 100, 100);
  measure_rate("rate_roll10", 16, 64);

  set_source(1024, 512, BORDER_CLAMP, 102, 0);
  set_affine(2.0, 0.0, 20.0, 0.67, 1.0, 30.0);
  traffic(20, 60, 100, 1, 100, 100);
  measure_rate("rate_limit", 16, 32);
endtask

// ============================================================================
// Counterexamples of the slot protocol
// ============================================================================
// Each test below replays one trace of the protocol model on the RTL.

// Directory lookups per tile
int dir_lookups[int];

always @(posedge clk) begin
  if (rst_n) begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      if (u_dut.dir_port.req_valid[h] && u_dut.dir_port.req_ready[h]) begin
        int key;
        key = tile_key(int'(u_dut.dir_port.req_tx[h]), int'(u_dut.dir_port.req_ty[h]));
        dir_lookups[key]++;
      end
    end
  end
end

longint ev_hit_replaced;

always @(posedge clk) begin
  if (rst_n) begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      if (h == 0) begin
        ev_hit_replaced += longint'(u_dut.u_dir.g_half[0].u_half.r_hold
                                    && u_dut.u_dir.g_half[0].u_half.r_hit_vec != '0
                                    && u_dut.u_dir.g_half[0].u_half.r_hit_way == u_dut.u_dir.g_half[0].u_half.victim);
      end
    end
  end
end

// Set of half 0 that the counterexamples crowd, chosen so that its tiles in
// rows 0 to 9 lie within the first 256 source columns
localparam int CexSet = 12;

// Quad sampling tile (tx, ty) of half 0 in all channels, or three tiles
task automatic tile_quad(int line, int qx, int tx[NUM_CH], int ty[NUM_CH]);
  int px[NUM_CH];
  int py[NUM_CH];
  for (int c = 0; c < NUM_CH; c++) begin
    px[c] = 8 * tx[c] + 2;
    py[c] = 8 * ty[c] + 2;
  end
  quad_queue.push_back(point_quad(frame_number, line, qx, px, py));
endtask

// Push the table's entries of half 0 out through other sets
task automatic churn_table(int line);
  for (int k = 0; k < 20; k++) begin
    tile_quad(line, k, '{20 + 2 * k, 20 + 2 * k, 20 + 2 * k}, '{30, 30, 30});
  end
endtask

task automatic cex_start(string name, int seed);
  test_name = name;
  clear_counts();
  dir_lookups.delete();
  ev_hit_replaced = 0;
  set_source(512, 512, BORDER_CLAMP, seed, 0);
  traffic(10, 20, 100, 1, 100, 100);
  start_frame();
endtask

// Tile of half 0 in row `row` of the set that the counterexamples use
function automatic int cex_column(int row);
  return set_column(CexSet, row, 0);
endfunction

task automatic cex_hit_on_replaced_way();
  int tx;
  cex_start("cex_hit_on_replaced_way", 201);
  tx = cex_column(0);
  tile_quad(0, 0, '{tx, tx, tx}, '{0, 0, 0});
  wait_idle(5000);
  tx = cex_column(1);
  tile_quad(1, 0, '{tx, tx, tx}, '{1, 1, 1});
  wait_idle(5000);
  churn_table(2);
  wait_idle(20000);
  // Six ways pinned by records held at the sampler
  pix_ready_pct = 0;
  for (int k = 2; k < 8; k++) begin
    tx = cex_column(k);
    tile_quad(3, k, '{tx, tx, tx}, '{k, k, k});
  end
  repeat (400) @(posedge clk);
  // A replaces B, B is held, misses and takes the remaining way
  tile_quad(10, 0, '{cex_column(8), cex_column(0), cex_column(8)}, '{8, 0, 8});
  repeat (400) @(posedge clk);
  pix_ready_pct = 100;
  wait_idle(20000);
  report(test_name);
  expect_event("hit on the way being replaced", ev_hit_replaced);
  if (fetch_count[tile_key(cex_column(0), 0)] != 2) begin
    fail($sformatf("tile B fetched %0d times, expected 2", fetch_count[tile_key(cex_column(0), 0)]));
  end
endtask

task automatic cex_stale_directory_read();
  int tx;
  cex_start("cex_stale_directory_read", 202);
  pix_ready_pct = 0;
  for (int k = 0; k < 7; k++) begin
    tx = cex_column(k);
    tile_quad(0, k, '{tx, tx, tx}, '{k, k, k});
  end
  repeat (400) @(posedge clk);
  // Prefetch B to the same set lands right behind demand A
  tx         = cex_column(7);
  echo_pf_tx = cex_column(9);
  echo_pf_ty = 9;
  echo_ty    = 7;
  echo_tx    = tx;
  tile_quad(1, 0, '{tx, tx, tx}, '{7, 7, 7});
  repeat (400) @(posedge clk);
  pix_ready_pct = 100;
  wait_idle(20000);
  report(test_name);
  expect_event("prefetch held behind the allocation", ev_hold);
  if (fetch_count.exists(tile_key(cex_column(9), 9))) begin
    fail("prefetch B found a victim in a set of pinned and pending ways");
  end
endtask

// A prefetched tile stays until demand reaches it, also when the set is
// crowded with tiles that demand touched after the prefetch
task automatic test_prefetch_kept();
  int tx;
  cex_start("prefetch_kept", 208);
  cfg.pf_lead = PF_LEAD_W'(4);
  for (int k = 0; k < 7; k++) begin
    tx = cex_column(k);
    tile_quad(0, k, '{tx, tx, tx}, '{k, k, k});
  end
  wait_idle(20000);
  churn_table(0);
  wait_idle(20000);
  prefetch(cex_column(7), 7);
  wait (pref_queue[0].size() == 0);
  wait_idle(20000);
  for (int k = 0; k < 7; k++) begin
    tx = cex_column(k);
    tile_quad(2, k, '{tx, tx, tx}, '{k, k, k});
  end
  wait_idle(20000);
  churn_table(2);
  wait_idle(20000);
  tx = cex_column(8);
  tile_quad(3, 0, '{tx, tx, tx}, '{8, 8, 8});
  wait_idle(20000);
  tx = cex_column(7);
  tile_quad(4, 0, '{tx, tx, tx}, '{7, 7, 7});
  wait_idle(20000);
  report(test_name);
  check_counts();
  if (fetch_count[tile_key(cex_column(7), 7)] != 1) begin
    fail($sformatf("prefetched tile fetched %0d times, expected once",
                   fetch_count[tile_key(cex_column(7), 7)]));
  end
endtask

// A prefetch into a full set whose ways are all recent is dropped and
// reports the newest pin of the set. The testbench keeps its own pins for
// that set, the sequence number of the newest quad that used each tile.
// Before each prefetch the table entries of half 0 are pushed out through
// other sets, so that every reference has reached the directory.
int drop_pins[int];
int drop_quads;

task automatic drop_reference(int row);
  int tx;
  tx = cex_column(row);
  tile_quad(0, drop_quads, '{tx, tx, tx}, '{row, row, row});
  drop_pins[row] = drop_quads;
  drop_quads++;
endtask

// Forty tiles of half 0, more than twice the table, in sets 40 + round to
// 59 + round and 50 + round to 5 + round, so that every entry leaves
task automatic drop_churn(int round);
  for (int k = 0; k < 40; k++) begin
    int tx;
    int ty;
    tx = 20 + 2 * (k % 20);
    ty = 30 + 10 * (k / 20) + round;
    tile_quad(0, drop_quads, '{tx, tx, tx}, '{ty, ty, ty});
    drop_quads++;
  end
endtask

// Newest pin of the set in the testbench's own pins
function automatic int drop_newest();
  int newest;
  newest = 0;
  foreach (drop_pins[r]) begin
    if (drop_pins[r] > newest) begin
      newest = drop_pins[r];
    end
  end
  return newest;
endfunction

task automatic drop_check(int row, int want);
  int tx;
  tx = cex_column(row);
  wait (pref_queue[0].size() == 0);
  wait_idle(20000);
  if (drop_reports[0].size() != 1) begin
    fail($sformatf("prefetch of (%0d, %0d) gave %0d drop reports, expected 1", tx, row,
                   drop_reports[0].size()));
  end else if (drop_reports[0][0].tx != tx || drop_reports[0][0].ty != row) begin
    fail($sformatf("drop reported for (%0d, %0d), expected (%0d, %0d)", drop_reports[0][0].tx,
                   drop_reports[0][0].ty, tx, row));
  end else if (drop_reports[0][0].seq != want) begin
    fail($sformatf("drop of (%0d, %0d) reports pin %0d, the newest quad of its set is %0d", tx,
                   row, drop_reports[0][0].seq, want));
  end
  if (fetch_count.exists(tile_key(tx, row))) begin
    fail($sformatf("prefetch of (%0d, %0d) replaced a recent way", tx, row));
  end
endtask

task automatic drop_expect(int round);
  int row;
  row = CACHE_WAYS + round;
  drop_churn(round);
  wait_idle(20000);
  drop_reports[0].delete();
  prefetch(cex_column(row), row);
  drop_check(row, drop_newest());
endtask

task automatic test_drop_report();
  cex_start("drop_report", 209);
  drop_pins.delete();
  drop_quads = 0;

  // All quads lie in line 0, so every way of the set stays recent
  for (int row = 0; row < CACHE_WAYS; row++) begin
    drop_reference(row);
  end
  drop_reference(5);
  drop_reference(2);
  drop_reference(6);
  drop_reference(3);
  drop_expect(0);

  // The table has let go of these tiles, so the lookups write the pins
  drop_reference(1);
  drop_reference(4);
  drop_expect(1);

  drop_reference(0);
  drop_reference(7);
  drop_reference(0);
  drop_expect(2);

  // A demand hit writes its pin in the clock in which the prefetch right
  // behind it reads the set
  drop_reports[0].delete();
  echo_pf_tx = cex_column(CACHE_WAYS + 3);
  echo_pf_ty = CACHE_WAYS + 3;
  echo_ty    = 5;
  echo_tx    = cex_column(5);
  drop_reference(5);
  wait (echo_tx < 0);
  drop_check(CACHE_WAYS + 3, drop_newest());

  report(test_name);
  check_counts();
endtask

task automatic cex_stall_without_table_writeback();
  test_name = "cex_stall_without_table_writeback";
  test_full_set();
endtask

task automatic cex_table_writeback_pin_regression();
  cex_start("cex_table_writeback_pin_regression", 203);
  traffic(60, 80, 100, 1, 100, 100);
  tile_quad(0, 0, '{4, 4, 4}, '{0, 0, 0});
  tile_quad(0, 1, '{4, 6, 4}, '{0, 0, 0});
  tile_quad(0, 2, '{4, 4, 4}, '{0, 0, 0});
  churn_table(1);
  wait_idle(20000);
  report(test_name);
  if (dir_lookups[tile_key(4, 0)] != 1) begin
    fail($sformatf("tile A looked up %0d times in the directory", dir_lookups[tile_key(4, 0)]));
  end
endtask

// Quads from the replaying one to the newest need `tiles` tiles of one set
task automatic younger_run(int tiles, output bit stalled);
  int last_out;
  int quiet;
  for (int k = 0; k < tiles; k += 3) begin
    int rows[NUM_CH];
    rows = '{k % tiles, (k + 1) % tiles, (k + 2) % tiles};
    tile_quad(0, k / 3, '{cex_column(rows[0]), cex_column(rows[1]), cex_column(rows[2])}, rows);
    tile_quad(0, 8 + k / 3, '{cex_column(0), cex_column(1), cex_column(2)}, '{0, 1, 2});
  end
  stalled  = 1'b0;
  last_out = 0;
  quiet    = 0;
  while (quiet < 3000 && (quad_queue.size() > 0 || expect_queue.size() > 0 || busy)) begin
    @(posedge clk);
    if (quads_out != last_out) begin
      last_out = quads_out;
      quiet    = 0;
    end else begin
      quiet++;
    end
  end
  if (quiet >= 3000) begin
    stalled = 1'b1;
    frame.abort <= 1'b1;
    frame.run   <= 1'b0;
    @(posedge clk);
    quad_queue.delete();
    repeat (2) @(posedge clk);
    expect_queue.delete();
    wait (write_queue.size() == 0 && done_queue.size() == 0);
  end
endtask

task automatic cex_younger_quad_takes_last_way();
  bit stalled;
  cex_start("cex_younger_quad_8", 204);
  traffic(200, 300, 100, 1, 100, 100);
  younger_run(8, stalled);
  report(test_name);
  if (stalled) begin
    fail("eight tiles of one set did not complete");
  end
  cex_start("cex_younger_quad_9", 205);
  traffic(200, 300, 100, 1, 100, 100);
  younger_run(9, stalled);
  report(test_name);
  $display("%s: %s", test_name, stalled ? "stalled, recovered by abort and flush" : "completed");
  cex_start("cex_younger_quad_after", 206);
  queue_frame_region(4, 16, 0);
  wait_idle(20000);
endtask

task automatic cex_flush_with_read_in_flight();
  cex_start("cex_flush_with_read_in_flight", 207);
  set_warp(10.0, 0.8, 128.0, 16.0, 256.0, 256.0, 0.004);
  traffic(200, 400, 100, 1, 100, 100);
  queue_frame_region(8, 64, 0);
  repeat (300) @(posedge clk);
  // Completions after the abort are dropped by the fill path
  frame.abort <= 1'b1;
  frame.run   <= 1'b0;
  drop_fills = 1'b1;
  @(posedge clk);
  quad_queue.delete();
  repeat (2) @(posedge clk);
  expect_queue.delete();
  wait (write_queue.size() == 0 && done_queue.size() == 0);
  drop_fills = 1'b0;
  test_name  = "cex_flush_next_frame";
  clear_counts();
  start_frame();
  queue_frame_region(8, 64, 0);
  wait_idle(50000);
  report(test_name);
endtask

// Tickets wrap while fills are in flight, and a held record sees it
task automatic cex_ticket_wrap();
  cex_start("cex_ticket_wrap", 208);
  set_source(2048, 2048, BORDER_CLAMP, 208, 0);
  traffic(30, 90, 100, 1, 100, 100);
  for (int k = 0; k < 23000; k++) begin
    int tx[NUM_CH];
    int ty[NUM_CH];
    for (int c = 0; c < NUM_CH; c++) begin
      tx[c] = int'($urandom % 256);
      ty[c] = int'($urandom % 256);
    end
    tile_quad(k / 64, k % 64, tx, ty);
  end
  wait_idle(2000000);
  report(test_name);
  if (fills_issued <= 65536) begin
    fail($sformatf("only %0d fills, the ticket did not wrap", fills_issued));
  end
endtask

// Record R waits in the sample queue behind 64 fillers while the sampler
// is held. Prefetches then take 65,535 further tickets, so the counter
// issues R's ticket again. That fill is held, the sampler released, and R
// must wait for it and then sample its own tile.
//
// Prefetched slots are touched PREFETCH.LEAD lines past the demand
// position, so with the demand position standing still they stay recent,
// and the cap of 384 PREFETCHED slots stops the prefetches after one
// round. Each round therefore fills 8 ways of 23 sets per half (368 slots,
// below the cap) and then moves the demand position 6 lines on with one
// quad in a spare set, so that the next round replaces the last one.
localparam int WrapFillers = 64;
localparam int WrapSets    = 23;
localparam int WrapStep    = 6;

int     wrap_tile;
int     wrap_ticket;
int     wrap_issues;
int     wrap_line;
longint wrap_done  [$];
longint wrap_issued[$];
longint wrap_out;

always @(posedge clk) begin
  if (rst_n && wrap_tile >= 0) begin
    if (fill_req.valid && fill_req.ready) begin
      if (wrap_ticket < 0 && tile_key(fill_req.data.tx, fill_req.data.ty) == wrap_tile) begin
        wrap_ticket = int'(fill_req.data.ticket);
      end
      if (wrap_ticket >= 0 && int'(fill_req.data.ticket) == wrap_ticket) begin
        wrap_issues++;
        wrap_issued.push_back(cycle);
      end
    end
    if (fill_done.done_valid && wrap_ticket >= 0 && int'(fill_done.done_ticket) == wrap_ticket) begin
      wrap_done.push_back(cycle);
    end
    if (pix.valid && pix.ready && int'(pix.data.line) == wrap_line && pix.data.qx == 0) begin
      wrap_out = cycle;
    end
  end
end

// Tile `index` of a set in one half of the 2048-pixel source
function automatic int wrap_column(int set, int half, int index);
  return set_column(set, index % 256, half) + 2 * CACHE_SETS * ((index / 256) % 2);
endfunction

task automatic cex_stale_ticket_after_wrap();
  int     tx;
  int     ty;
  int     line;
  int     rounds;
  int     waited;
  longint start;
  bit     refused;

  cex_start("cex_stale_ticket_after_wrap", 210);
  set_source(2048, 2048, BORDER_CLAMP, 210, 0);
  cfg.pf_lead = PF_LEAD_W'(4);
  traffic(10, 20, 100, 1, 100, 0);
  wrap_ticket = -1;
  wrap_issues = 0;
  wrap_line   = 1;
  wrap_out    = -1;
  wrap_done.delete();
  wrap_issued.delete();
  start = cycle;

  // Fillers and R with the sampler held
  tx = wrap_column(63, 0, 100);
  for (int k = 0; k < WrapFillers; k++) begin
    tile_quad(0, k, '{tx, tx, tx}, '{100, 100, 100});
  end
  tx        = wrap_column(62, 1, 100);
  wrap_tile = tile_key(tx, 100);
  tile_quad(wrap_line, 0, '{tx, tx, tx}, '{100, 100, 100});
  waited = 0;
  while (wrap_done.size() == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (wrap_done.size() == 0) begin
    fail("the fill of record R never completed");
  end
  held_ticket = wrap_ticket;

  // Rounds of prefetches until R's ticket is issued again
  line    = wrap_line;
  rounds  = 0;
  refused = 1'b0;
  while (wrap_issues < 2 && !refused && wrap_done.size() == 1) begin
    for (int k = 0; k < CACHE_WAYS; k++) begin
      for (int s = 0; s < WrapSets; s++) begin
        for (int h = 0; h < CACHE_HALVES; h++) begin
          prefetch(wrap_column(s, h, CACHE_WAYS * rounds + k), (CACHE_WAYS * rounds + k) % 256);
        end
      end
    end
    waited = 0;
    while (wrap_issues < 2 && pref_queue[0].size() + pref_queue[1].size() > 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (wrap_issues >= 2) begin
      break;
    end
    if (waited >= 5000) begin
      refused = 1'b1;
      fail($sformatf("prefetches refused in round %0d with %0d queued", rounds,
                     pref_queue[0].size() + pref_queue[1].size()));
      break;
    end
    repeat (20) @(posedge clk);
    wait (wrap_issues >= 2 || (write_queue.size() == 0 && done_queue.size() == 0));
    if (wrap_issues >= 2) begin
      break;
    end

    // Demand position on by WrapStep lines
    line += WrapStep;
    ty = 44 + rounds / 80;
    tx = wrap_column(24 + (rounds / 2) % 40, rounds % 2, ty);
    tile_quad(line, 0, '{tx, tx, tx}, '{ty, ty, ty});
    waited = 0;
    while (!fetch_count.exists(tile_key(tx, ty)) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!fetch_count.exists(tile_key(tx, ty))) begin
      refused = 1'b1;
      fail($sformatf("demand quad of round %0d never looked up its tile", rounds));
    end
    rounds++;
  end
  pref_queue[0].delete();
  pref_queue[1].delete();

  // Release the sampler while R's ticket is in flight again
  if (wrap_issues >= 2) begin
    repeat (200) @(posedge clk);
    pix_ready_pct = 100;
    repeat (1000) @(posedge clk);
    if (wrap_out >= 0) begin
      fail("record R sampled while its ticket was in flight again");
    end
    if (quads_out < WrapFillers) begin
      fail($sformatf("%0d of the %0d fillers ahead of R sampled", quads_out, WrapFillers));
    end
  end else begin
    fail($sformatf("ticket %0d issued %0d times", wrap_ticket, wrap_issues));
  end
  held_ticket   = -1;
  pix_ready_pct = 100;
  wait_idle(50000);
  report(test_name);
  $display("%s: %0d rounds, ticket %0d issued at clocks %p, completed at %p, R out at %0d, %0d clocks",
           test_name, rounds, wrap_ticket, wrap_issued, wrap_done, wrap_out, cycle - start);
  if (wrap_done.size() != 2 || wrap_out < 0 || wrap_out <= wrap_done[1]) begin
    fail($sformatf("record R out at clock %0d, its ticket completed at %p", wrap_out, wrap_done));
  end
  wrap_tile = -1;
endtask

// ============================================================================
// Table write-backs in the select clock of a lookup
// ============================================================================
// The testbench keeps its own copy of the ways of half 0. It is updated from
// the demand requests and responses, the table write-backs and the fill
// completions at the directory port, and from the fills of tiles that only
// the testbench prefetched. Each update carries the clock of its directory
// write, so the copy can be taken as the directory held it in any clock.
typedef enum int {
  WB_DEMAND,
  WB_WRITEBACK,
  WB_PREFETCH,
  WB_DONE
} wb_event_e;

typedef struct {
  longint    clock;
  wb_event_e kind;
  int        set;
  int        way;
  int        tile;
  int        seq;
} wb_update_t;

typedef struct {
  int tile;
  bit pending;
  bit held;
  bit pin_valid;
  int pin;
  bit pref;
  int touch;
} wb_way_t;

typedef struct {
  bit hit;
  bit alloc;
  bit drop;
  bit replay;
  int way;
} wb_outcome_t;

wb_update_t wb_log          [$];
int         wb_req_tile     [int];
int         wb_req_seq      [int];
bit         wb_prefetched   [int];
bit         wb_demanded     [int];
bit         wb_active;
int         wb_quads;
int         wb_lead;

// Lookup under test and what was seen of it
int         wb_watch_tile;
int         wb_watch_set;
longint     wb_watch_accept;
longint     wb_watch_select;
bit         wb_watch_writeback;
int         wb_watch_writeback_way;
int         wb_watch_writeback_seq;
int         wb_watch_retired;
longint     wb_watch_response;
int         wb_watch_response_way;
longint     wb_watch_drop;
int         wb_watch_drop_seq;
int         wb_watch_fill_slot;
bit         wb_watch_stalled;

function automatic int slot_set(int addr);
  return (addr / CACHE_WAYS) % CACHE_SETS;
endfunction

function automatic int slot_way(int addr);
  return addr % CACHE_WAYS;
endfunction

// Updates are kept in clock order, because a demand write is seen one clock
// late in its response
function automatic void wb_push(longint clock, wb_event_e kind, int addr, int tile, int seq);
  wb_update_t update;
  int         position;
  update.clock = clock;
  update.kind  = kind;
  update.set   = slot_set(addr);
  update.way   = slot_way(addr);
  update.tile  = tile;
  update.seq   = seq;
  position     = wb_log.size();
  while (position > 0 && wb_log[position-1].clock > clock) begin
    position--;
  end
  wb_log.insert(position, update);
endfunction

task automatic wb_reset();
  wb_log.delete();
  wb_req_tile.delete();
  wb_req_seq.delete();
  wb_prefetched.delete();
  wb_demanded.delete();
  wb_quads               = 0;
  wb_watch_tile          = -1;
  wb_watch_set           = -1;
  wb_watch_accept        = -1;
  wb_watch_select        = -1;
  wb_watch_writeback     = 1'b0;
  wb_watch_writeback_way = -1;
  wb_watch_writeback_seq = -1;
  wb_watch_retired       = 0;
  wb_watch_response      = -1;
  wb_watch_response_way  = -1;
  wb_watch_drop          = -1;
  wb_watch_drop_seq      = -1;
  wb_watch_fill_slot     = -1;
  wb_watch_stalled       = 1'b0;
endtask

always @(posedge clk) begin
  if (rst_n && wb_active) begin
    // Demand requests and their directory writes
    if (u_dut.dir_port.req_valid[0] && u_dut.dir_port.req_ready[0]) begin
      int key;
      key = tile_key(int'(u_dut.dir_port.req_tx[0]), int'(u_dut.dir_port.req_ty[0]));
      wb_req_tile[int'(u_dut.dir_port.req_id[0])] = key;
      wb_req_seq[int'(u_dut.dir_port.req_id[0])]  = int'(u_dut.dir_port.req_seq[0]);
      wb_demanded[key] = 1'b1;
      if (key == wb_watch_tile) begin
        wb_watch_accept = cycle;
      end
    end
    if (u_dut.dir_port.rsp_valid[0]) begin
      int id;
      id = int'(u_dut.dir_port.rsp_id[0]);
      wb_push(cycle - 1, WB_DEMAND, int'(u_dut.dir_port.rsp_addr[0]), wb_req_tile[id],
              wb_req_seq[id]);
      if (wb_req_tile[id] == wb_watch_tile && wb_watch_response < 0) begin
        wb_watch_response     = cycle;
        wb_watch_response_way = slot_way(int'(u_dut.dir_port.rsp_addr[0]));
      end
    end
    if (u_dut.dir_port.pin_valid[0]) begin
      wb_push(cycle, WB_WRITEBACK, int'(u_dut.dir_port.pin_addr[0]), -1,
              int'(u_dut.dir_port.pin_seq[0]));
    end
    if (u_dut.dir_port.stalled[0] && wb_watch_accept >= 0 && wb_watch_response < 0) begin
      wb_watch_stalled = 1'b1;
    end

    // Fills
    if (fill_done.done_valid && fill_done.done_slot[SLOT_W-1] == 1'b0) begin
      wb_push(cycle, WB_DONE, int'(fill_done.done_slot[SLOT_W-2:0]), -1, 0);
    end
    if (fill_req.valid && fill_req.ready && fill_req.data.slot[SLOT_W-1] == 1'b0) begin
      int key;
      key = tile_key(int'(fill_req.data.tx), int'(fill_req.data.ty));
      if (wb_prefetched.exists(key) && !wb_demanded.exists(key)) begin
        wb_push(cycle - 1, WB_PREFETCH, int'(fill_req.data.slot[SLOT_W-2:0]), key, 0);
      end
      if (key == wb_watch_tile) begin
        wb_watch_fill_slot = int'(fill_req.data.slot[SLOT_W-2:0]);
      end
    end

    // First select of the watched lookup and the write-back of that clock
    if (u_dut.u_dir.g_half[0].u_half.s_load && wb_watch_select < 0
        && tile_key(int'(u_dut.u_dir.g_half[0].u_half.s_req.tx),
                    int'(u_dut.u_dir.g_half[0].u_half.s_req.ty)) == wb_watch_tile) begin
      wb_watch_select = cycle;
      if (u_dut.dir_port.pin_valid[0]
          && slot_set(int'(u_dut.dir_port.pin_addr[0])) == wb_watch_set) begin
        wb_watch_writeback     = 1'b1;
        wb_watch_writeback_way = slot_way(int'(u_dut.dir_port.pin_addr[0]));
        wb_watch_writeback_seq = int'(u_dut.dir_port.pin_seq[0]);
      end
    end
    if (wb_watch_select >= 0 && cycle == wb_watch_select + 1) begin
      wb_watch_retired = int'(u_dut.retire.retired);
    end

    // Drop report of the watched prefetch
    if (pref.tile_drop[0]
        && tile_key(int'(pref.drop_tx[0]), int'(pref.drop_ty[0])) == wb_watch_tile) begin
      wb_watch_drop     = cycle;
      wb_watch_drop_seq = int'(pref.drop_seq[0]);
    end
  end
end

// Ways of one set as the directory holds them in `clock`, that is with
// every write of the clocks before it
function automatic void wb_state(longint clock, int set, output wb_way_t ways[CACHE_WAYS],
                                 output int newest);
  for (int w = 0; w < CACHE_WAYS; w++) begin
    ways[w] = '{tile: -1, pending: 1'b0, held: 1'b0, pin_valid: 1'b0, pin: 0, pref: 1'b0,
                touch: 0};
  end
  newest = 0;
  foreach (wb_log[k]) begin
    wb_update_t u;
    u = wb_log[k];
    if (u.clock >= clock || u.set != set) begin
      continue;
    end
    case (u.kind)
      WB_DEMAND: begin
        if (ways[u.way].tile != u.tile) begin
          ways[u.way].tile    = u.tile;
          ways[u.way].pending = 1'b1;
          newest              = u.way;
        end
        ways[u.way].held      = 1'b1;
        ways[u.way].pin_valid = 1'b1;
        ways[u.way].pin       = u.seq;
        ways[u.way].pref      = 1'b0;
        ways[u.way].touch     = 0;
      end
      WB_WRITEBACK: begin
        ways[u.way].held      = 1'b0;
        ways[u.way].pin_valid = 1'b1;
        ways[u.way].pin       = u.seq;
        ways[u.way].touch     = 0;
      end
      WB_PREFETCH: begin
        ways[u.way].tile      = u.tile;
        ways[u.way].pending   = 1'b1;
        ways[u.way].held      = 1'b0;
        ways[u.way].pin_valid = 1'b0;
        ways[u.way].pref      = 1'b1;
        ways[u.way].touch     = wb_lead;
        newest                = u.way;
      end
      default: begin
        ways[u.way].pending = 1'b0;
      end
    endcase
  end
endfunction

// Outcome of a lookup read from the set as the directory held it at the end
// of its select clock. Every quad of these cases lies in output line 0, so
// every touch is recent, a demand touch lies in line 0 and a prefetch touch
// PREFETCH.LEAD lines further down.
function automatic wb_outcome_t wb_decide(bit is_prefetch, int tile, int set, longint select,
                                          int retired);
  wb_way_t     ways     [CACHE_WAYS];
  bit          eligible [CACHE_WAYS];
  int          newest;
  int          victim;
  wb_outcome_t out;
  out = '{hit: 1'b0, alloc: 1'b0, drop: 1'b0, replay: 1'b0, way: -1};
  wb_state(select + 1, set, ways, newest);
  for (int w = 0; w < CACHE_WAYS; w++) begin
    if (ways[w].tile == tile) begin
      out.hit = 1'b1;
      out.way = w;
      return out;
    end
  end

  victim = -1;
  for (int w = 0; w < CACHE_WAYS; w++) begin
    eligible[w] = (ways[w].tile < 0) || (!ways[w].pending && !ways[w].held
        && !(ways[w].pin_valid && ways[w].pin >= retired));
    if (victim < 0 && eligible[w] && ways[w].tile < 0) begin
      victim = w;
    end
  end
  if (victim < 0 && eligible[newest] && !ways[newest].pref) begin
    victim = newest;
  end
  if (victim < 0) begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (eligible[w] && (victim < 0 || ways[w].touch < ways[victim].touch)) begin
        victim = w;
      end
    end
  end

  out.way = victim;
  if (victim < 0) begin
    out.drop   = is_prefetch;
    out.replay = !is_prefetch;
  end else if (is_prefetch && ways[victim].tile >= 0) begin
    out.drop = 1'b1;
  end else begin
    out.alloc = 1'b1;
  end
  return out;
endfunction

// Newest pin of a set as the directory holds it in `clock`
function automatic int wb_newest_pin(int set, longint clock);
  wb_way_t ways[CACHE_WAYS];
  int      newest;
  int      pin;
  wb_state(clock, set, ways, newest);
  pin = 0;
  for (int w = 0; w < CACHE_WAYS; w++) begin
    if (ways[w].pin_valid && ways[w].pin > pin) begin
      pin = ways[w].pin;
    end
  end
  return pin;
endfunction

// One quad of output line 0 sampling tile (tx[c], ty[c]) in channel c
task automatic wb_quad(int tx[NUM_CH], int ty[NUM_CH]);
  tile_quad(0, wb_quads, tx, ty);
  wb_quads++;
endtask

task automatic wb_check(string name, bit is_prefetch, bit same_way, int reuse_seq);
  wb_way_t     ways   [CACHE_WAYS];
  int          newest;
  wb_outcome_t want;
  string       outcome;

  if (wb_watch_select < 0) begin
    fail("watched lookup never selected");
    return;
  end
  if (!wb_watch_writeback) begin
    fail($sformatf("case not reached: no write-back to set %0d in the select clock %0d",
                   wb_watch_set, wb_watch_select));
    return;
  end
  $display("%s: lookup selected in clock %0d with a write-back of way %0d, pin %0d",
           name, wb_watch_select, wb_watch_writeback_way, wb_watch_writeback_seq);

  // The write-back is the one of tile X, carrying its newest quad
  wb_state(wb_watch_select, wb_watch_set, ways, newest);
  if (ways[wb_watch_writeback_way].tile != tile_key(cex_column(0), 0)) begin
    fail($sformatf("write-back of way %0d holding tile %0d, not tile X",
                   wb_watch_writeback_way, ways[wb_watch_writeback_way].tile));
  end
  if (wb_watch_writeback_seq != reuse_seq) begin
    fail($sformatf("write-back of tile X carries pin %0d, its newest quad is %0d",
                   wb_watch_writeback_seq, reuse_seq));
  end

  want = wb_decide(is_prefetch, wb_watch_tile, wb_watch_set, wb_watch_select, wb_watch_retired);
  outcome = want.hit ? "hit" : want.alloc ? "allocation" : want.drop ? "drop" : "replay";
  $display("%s: model expects %s on way %0d (retire count %0d)", name, outcome, want.way,
           wb_watch_retired);
  if ((want.way == wb_watch_writeback_way) != same_way) begin
    fail($sformatf("case not reached: write-back on way %0d, lookup on way %0d",
                   wb_watch_writeback_way, want.way));
  end

  if (is_prefetch) begin
    if (want.drop) begin
      if (wb_watch_drop < 0) begin
        fail("prefetch not dropped");
      end else begin
        int pin;
        pin = wb_newest_pin(wb_watch_set, wb_watch_drop - 1);
        if (wb_watch_drop_seq != pin) begin
          fail($sformatf("dropped prefetch reports pin %0d, the newest pin of set %0d is %0d",
                         wb_watch_drop_seq, wb_watch_set, pin));
        end
      end
      if (fetch_count.exists(wb_watch_tile)) begin
        fail("dropped prefetch was filled");
      end
    end else begin
      fail("case not reached: the model does not drop the prefetch");
    end
  end else begin
    if (want.alloc) begin
      if (wb_watch_stalled) begin
        fail("demand lookup replayed with an eligible way in its set");
      end
      if (wb_watch_fill_slot != (wb_watch_set * CACHE_WAYS + want.way)) begin
        fail($sformatf("demand miss filled way %0d of set %0d, expected way %0d",
                       slot_way(wb_watch_fill_slot), slot_set(wb_watch_fill_slot), want.way));
      end
      if (wb_watch_response_way != want.way) begin
        fail($sformatf("demand lookup answered with way %0d, expected way %0d",
                       wb_watch_response_way, want.way));
      end
    end else begin
      fail("case not reached: the model does not allocate the demand miss");
    end
  end
endtask

// Set CexSet of half 0 holds tile X (row 0) in way 0, tiles of rows 1 to 6
// held by the table in ways 1 to 6 and a prefetched tile (row 7) in way 7.
// The table then holds 15 entries, with X as the one left idle longest. The
// next demand lookup takes the last free entry and the one after it lets X
// go, so X is written back in the select clock of the first of the two, or
// of a prefetch taken between them. X's newest quad has retired when the case
// frees its way and is still queued when it pins it.
task automatic writeback_case(string name, int seed, bit is_prefetch, bit same_way);
  int x_tx;
  int t_tx      [7];
  int other_tx  [8];
  int reuse_seq;

  cex_start(name, seed);
  cfg.pf_lead = PF_LEAD_W'(4);
  wb_lead     = 4;
  wb_reset();
  wb_active = 1'b1;

  x_tx = cex_column(0);
  for (int r = 1; r < 7; r++) begin
    t_tx[r] = cex_column(r);
  end
  for (int k = 0; k < 8; k++) begin
    other_tx[k] = 40 + 2 * k;
  end

  // Fill the set
  wb_quad('{x_tx, x_tx, x_tx}, '{0, 0, 0});
  wait_idle(5000);
  for (int r = 1; r < 7; r++) begin
    wb_quad('{t_tx[r], t_tx[r], t_tx[r]}, '{r, r, r});
  end
  wait_idle(5000);
  wb_prefetched[tile_key(cex_column(7), 7)] = 1'b1;
  prefetch(cex_column(7), 7);
  wait (pref_queue[0].size() == 0);
  wait_idle(5000);
  for (int k = 0; k < 8; k++) begin
    wb_quad('{other_tx[k], other_tx[k], other_tx[k]}, '{30, 30, 30});
  end
  wait_idle(5000);

  // Stop the sampler behind enough quads that X's reuse stays queued
  if (!same_way) begin
    pix_ready_pct = 0;
    for (int k = 0; k < 48; k++) begin
      wb_quad('{other_tx[k%8], other_tx[(k+1)%8], other_tx[(k+2)%8]}, '{30, 30, 30});
    end
  end

  // Reuse X, then every other entry after it
  reuse_seq = wb_quads;
  wb_quad('{x_tx, x_tx, x_tx}, '{0, 0, 0});
  wb_quad('{t_tx[1], t_tx[2], t_tx[3]}, '{1, 2, 3});
  wb_quad('{t_tx[4], t_tx[5], t_tx[6]}, '{4, 5, 6});
  wb_quad('{other_tx[0], other_tx[1], other_tx[2]}, '{30, 30, 30});
  wb_quad('{other_tx[3], other_tx[4], other_tx[5]}, '{30, 30, 30});
  wb_quad('{other_tx[6], other_tx[7], other_tx[7]}, '{30, 30, 30});
  if (same_way) begin
    wait_idle(5000);
  end else begin
    wait (quad_queue.size() == 0);
    repeat (400) @(posedge clk);
  end

  // Lookup under test and the one behind it
  wb_watch_set = CexSet;
  if (is_prefetch) begin
    // The prefetch goes in the clock after the demand lookup of tile H, in
    // which the quad after H needs no lookup, and tile N2 follows
    wb_watch_tile = tile_key(cex_column(9), 9);
    wb_prefetched[wb_watch_tile] = 1'b1;
    echo_pf_tx = cex_column(9);
    echo_pf_ty = 9;
    echo_ty    = 40;
    echo_tx    = 58;
    wb_quad('{58, 58, 58}, '{40, 40, 40});
    wb_quad('{t_tx[1], t_tx[2], t_tx[3]}, '{1, 2, 3});
    wb_quad('{60, 60, 60}, '{40, 40, 40});
  end else begin
    wb_watch_tile = tile_key(cex_column(8), 8);
    wb_quad('{cex_column(8), cex_column(8), cex_column(8)}, '{8, 8, 8});
    wb_quad('{60, 60, 60}, '{40, 40, 40});
  end
  wait (quad_queue.size() == 0);
  repeat (400) @(posedge clk);
  pix_ready_pct = 100;
  wait_idle(20000);
  echo_tx   = -1;
  wb_active = 1'b0;
  report(name);
  check_counts();
  wb_check(name, is_prefetch, same_way, reuse_seq);
endtask

task automatic test_writeback_select();
  writeback_case("writeback_prefetch_same", 211, 1'b1, 1'b1);
  writeback_case("writeback_prefetch_other", 212, 1'b1, 1'b0);
  writeback_case("writeback_demand_same", 213, 1'b0, 1'b1);
  writeback_case("writeback_demand_other", 214, 1'b0, 1'b0);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_one(string name);
  case (name)
    "warp": test_warp();
    "straddle": test_straddle();
    "merge": test_merge();
    "demand_prefetch": test_demand_prefetch();
    "prefetch_cap": test_prefetch_cap();
    "full_set": test_full_set();
    "debug": test_debug();
    "abort": test_abort();
    "reset": test_reset();
    "frame": test_frame();
    "prefetch_kept": test_prefetch_kept();
    "drop_report": test_drop_report();
    "rate": test_rate();
    "cex_hit_on_replaced_way": cex_hit_on_replaced_way();
    "cex_stale_directory_read": cex_stale_directory_read();
    "cex_stall_without_table_writeback": cex_stall_without_table_writeback();
    "cex_table_writeback_pin_regression": cex_table_writeback_pin_regression();
    "cex_younger_quad_takes_last_way": cex_younger_quad_takes_last_way();
    "cex_flush_with_read_in_flight": cex_flush_with_read_in_flight();
    "cex_ticket_wrap": cex_ticket_wrap();
    "cex_stale_ticket_after_wrap": cex_stale_ticket_after_wrap();
    "writeback_select": test_writeback_select();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

task automatic run_tests(string name);
  string names[$];
  if (name == "all") begin
    names = '{
        "straddle",
        "merge",
        "warp",
        "demand_prefetch",
        "prefetch_cap",
        "full_set",
        "debug",
        "abort",
        "reset",
        "frame",
        "prefetch_kept",
        "drop_report",
        "cex_hit_on_replaced_way",
        "cex_stale_directory_read",
        "cex_stall_without_table_writeback",
        "cex_table_writeback_pin_regression",
        "cex_younger_quad_takes_last_way",
        "cex_flush_with_read_in_flight",
        "cex_ticket_wrap",
        "writeback_select"
    };
  end else if (name == "cex") begin
    names = '{
        "cex_hit_on_replaced_way",
        "cex_stale_directory_read",
        "cex_stall_without_table_writeback",
        "cex_table_writeback_pin_regression",
        "cex_younger_quad_takes_last_way",
        "cex_flush_with_read_in_flight",
        "cex_ticket_wrap",
        "cex_stale_ticket_after_wrap"
    };
  end else begin
    names = '{name};
  end
  foreach (names[k]) begin
    run_one(names[k]);
  end
  test_name = name;
endtask
