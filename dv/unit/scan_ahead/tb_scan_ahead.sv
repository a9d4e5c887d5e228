// ============================================================================
// tb_scan_ahead.sv : scan-ahead prefetcher against the demand footprint
// ============================================================================

module tb_scan_ahead;
  import pa_pkg::*;

  // ==========================================================================
  // Clock, reset and harness
  // ==========================================================================
  localparam int unsigned MaxPoses = 8;
  localparam int unsigned MaxSlices = 128;
  localparam int unsigned RecentWindow = 36;
  localparam int unsigned GraceClocks = 1024;
  localparam int unsigned BehindLines = 12;
  localparam int unsigned LeadSlack = 128;
  localparam int unsigned HdrPerStall = 16;
  localparam int unsigned MaxMessages = 30;
  localparam int unsigned RowClocks = 150;
  localparam int unsigned SectorWindow = 16;
  localparam int unsigned DropClocks = 4;
  localparam real DisplayRate = 4.0 / 1.40;
  localparam int unsigned MaxSpanCols = 8;
  localparam int unsigned MaxSpanRows = 8;
  localparam int JumpStallClocks = 1 << 30;
  localparam longint OpenEnd = 64'sh3fff_ffff_ffff_ffff;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  pa_frame_if frame_if ();
  pa_mesh_if mesh_if ();
  pa_quad_if demand_if ();
  pa_pref_if pref_if ();
  pa_retire_if retire_if ();

  logic      [   SLICE_W-1:0] slices_latched;
  eye_cfg_t                   cfg;
  disp_cfg_t                  disp;
  logic                       slice_latch;
  logic      [   SLICE_W-1:0] latch_slice;
  pose_t     [           1:0] pose;
  pose_t                      pose_committed;
  logic                       pose_commit;
  logic      [MESH_IDX_W-1:0] mesh_release;
  logic      [ CNT_INC_W-1:0] cnt_pf_lookup;
  logic      [ CNT_INC_W-1:0] cnt_pf_duplicate;
  logic      [ CNT_INC_W-1:0] cnt_pf_retry;
  logic      [ CNT_INC_W-1:0] cnt_pf_retry_lost;

  pa_scan_ahead dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame            (frame_if),
      .slices_latched   (slices_latched),
      .cfg              (cfg),
      .disp             (disp),
      .slice_latch      (slice_latch),
      .latch_slice      (latch_slice),
      .pose             (pose),
      .pose_committed   (pose_committed),
      .pose_commit      (pose_commit),
      .mesh             (mesh_if),
      .mesh_release     (mesh_release),
      .demand           (demand_if),
      .retire           (retire_if),
      .pref             (pref_if),
      .cnt_pf_lookup    (cnt_pf_lookup),
      .cnt_pf_duplicate (cnt_pf_duplicate),
      .cnt_pf_retry     (cnt_pf_retry),
      .cnt_pf_retry_lost(cnt_pf_retry_lost)
  );

  assign frame_if.slices_latched = slices_latched;
  assign frame_if.rd_busy        = 1'b0;
  assign frame_if.coord_slice    = '0;
  assign frame_if.coord_done     = 1'b0;
  assign mesh_if.coord_rd_en     = 1'b0;
  assign mesh_if.coord_rd_row    = '0;
  assign mesh_if.coord_rd_col    = '0;
  assign mesh_if.coord_release   = mesh_release;
  assign retire_if.issued        = '0;

  // ==========================================================================
  // Scenario description
  // ==========================================================================
  typedef struct {
    int frame;
    int line;
    int value;
    int qx;
    int hold;
  } event_t;

  // Directory stall from quad (line, qx) until quad (to_line, to_qx) is
  // taken, then a demand pause of hold clocks
  typedef struct {
    int frame;
    int line;
    int qx;
    int to_line;
    int to_qx;
    int hold;
  } jump_t;

  string       cases_dir;
  string       case_name;
  int          src_w;
  int          src_h;
  int          hact;
  int          vact;
  int          line_clocks;
  int          blank_lines;
  int          border_mode;
  int          mesh_en;
  int          cell_w;
  int          cell_h;
  int          lead;
  int          ready_pct;
  int          hdr_pct;
  int          cap_per_10k;
  int          cap_min;
  int          cap_max;
  int          steady;
  int          demand_pct;
  int          drop_pct;
  int          drop_again_pct;
  int          drop_repeat;
  int          retire_lag;
  int          retry_bound;
  int          cleared_by;
  int          case_seed;
  int          need_lines;
  int          num_poses;
  homography_t pose_list      [  MaxPoses];
  int          frame_lines    [         $];
  int          frame_pose     [         $];
  int          frame_lead     [         $];
  event_t      reset_events   [         $];
  event_t      commit_events  [         $];
  event_t      stall_events   [         $];
  jump_t       jump_events    [         $];
  event_t      abort_events   [         $];

  // Derived geometry
  int          width;
  int          probes;
  int          tiles_x;
  int          tiles_y;
  longint      lead_pix;

  // Mesh and demand footprint of every pose from the reference model
  mesh_vert_t  verts          [MESH_VERTS] [MESH_VERTS];
  int          need_start     [  MaxPoses] [        ];
  int          need_x         [  MaxPoses] [         $];
  int          need_tile      [  MaxPoses] [         $];

  // ==========================================================================
  // Probe boxes
  // ==========================================================================
  typedef struct {
    bit done;
    bit none;
    bit required;
    int gx0;
    int gx1;
    int gy0;
    int gy1;
    bit gempty;
    int sx0;
    int sx1;
    int sy0;
    int sy1;
    bit sempty;
  } box_t;

  box_t boxes[MaxPoses][];

  function automatic real saturate(real value);
    if (value > 16384.0) return 16384.0;
    if (value < -16384.0) return -16384.0;
    return value;
  endfunction

  function automatic void mesh_bounds(int k, int y, output real x_lo, output real x_hi,
                                      output real y_lo, output real y_hi);
    int row;
    int col0;
    int col1;
    x_lo = 0.0;
    x_hi = 0.0;
    y_lo = 0.0;
    y_hi = 0.0;
    if (mesh_en == 0) return;
    row  = y / cell_h;
    col0 = (8 * k) / cell_w;
    col1 = (8 * k + 7) / cell_w + 1;
    if (col1 > 64) col1 = 64;
    x_lo = 1.0e9;
    x_hi = -1.0e9;
    y_lo = 1.0e9;
    y_hi = -1.0e9;
    for (int i = row; i <= row + 1; i++) begin
      for (int j = col0; j <= col1; j++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          real dx;
          real dy;
          dx = real'($signed(verts[i][j][32*c+:16])) / 64.0;
          dy = real'($signed(verts[i][j][32*c+16+:16])) / 64.0;
          if (dx < x_lo) x_lo = dx;
          if (dx > x_hi) x_hi = dx;
          if (dy < y_lo) y_lo = dy;
          if (dy > y_hi) y_hi = dy;
        end
      end
    end
  endfunction

  // Clamp mode pins both bounds to the image, border mode intersects
  function automatic bit fit_axis(inout int low, inout int high, input int size);
    if (border_mode != 0) begin
      if (low < 0) low = 0;
      if (high > size - 1) high = size - 1;
      return low > high;
    end
    if (low < 0) low = 0;
    if (low > size - 1) low = size - 1;
    if (high < 0) high = 0;
    if (high > size - 1) high = size - 1;
    return 1'b0;
  endfunction

  function automatic int tile_span(int low, int high);
    return (high >>> 3) - (low >>> 3) + 1;
  endfunction

  function automatic void make_box(int pid, int k, int y, output box_t box);
    homography_t h;
    longint      big_x   [2];
    longint      big_y   [2];
    longint      big_w   [2];
    real         sx      [2];
    real         sy      [2];
    real         mx_lo;
    real         mx_hi;
    real         my_lo;
    real         my_hi;
    int          base_x0;
    int          base_x1;
    int          base_y0;
    int          base_y1;
    bit          empty_x;
    bit          empty_y;

    h = pose_list[pid];
    box = '{default: 0};
    box.done = 1'b1;
    for (int e = 0; e < 2; e++) begin
      longint x;
      x = longint'(8 * k + 8 * e);
      big_x[e] = longint'(h.a) * x + longint'(h.b) * y + longint'(h.c);
      big_y[e] = longint'(h.d) * x + longint'(h.e) * y + longint'(h.f);
      big_w[e] = (longint'(h.i) <<< 16) + longint'(h.g) * x + longint'(h.h) * y;
      if (big_w[e] < (64'sd1 <<< W_MIN_LOG2)) begin
        box.none = 1'b1;
        return;
      end
      sx[e] = saturate(real'(big_x[e]) * 65536.0 / real'(big_w[e]));
      sy[e] = saturate(real'(big_y[e]) * 65536.0 / real'(big_w[e]));
    end
    mesh_bounds(k, y, mx_lo, mx_hi, my_lo, my_hi);
    base_x0 = int'($floor(((sx[0] < sx[1]) ? sx[0] : sx[1]) + mx_lo)) - 1;
    base_x1 = int'($floor(((sx[0] > sx[1]) ? sx[0] : sx[1]) + mx_hi)) + 2;
    base_y0 = int'($floor(((sy[0] < sy[1]) ? sy[0] : sy[1]) + my_lo)) - 1;
    base_y1 = int'($floor(((sy[0] > sy[1]) ? sy[0] : sy[1]) + my_hi)) + 2;

    // Grown by one texel
    box.gx0 = base_x0 - 1;
    box.gx1 = base_x1 + 1;
    box.gy0 = base_y0 - 1;
    box.gy1 = base_y1 + 1;
    empty_x = fit_axis(box.gx0, box.gx1, src_w);
    empty_y = fit_axis(box.gy0, box.gy1, src_h);
    box.gempty = empty_x | empty_y;

    // Shrunk by one texel
    box.sx0 = base_x0 + 1;
    box.sx1 = base_x1 - 1;
    box.sy0 = base_y0 + 1;
    box.sy1 = base_y1 - 1;
    empty_x = fit_axis(box.sx0, box.sx1, src_w);
    empty_y = fit_axis(box.sy0, box.sy1, src_h);
    box.sempty = empty_x | empty_y;

    // Span rule: a shrunk box that is too large rules out any request
    if (!box.sempty && (tile_span(
            box.sx0, box.sx1
        ) > MaxSpanCols || tile_span(
            box.sy0, box.sy1
        ) > MaxSpanRows)) begin
      box.none = 1'b1;
      return;
    end
    box.required = !box.gempty && tile_span(box.gx0, box.gx1) <= MaxSpanCols &&
        tile_span(box.gy0, box.gy1) <= MaxSpanRows;
  endfunction

  function automatic box_t get_box(int pid, int k, int y);
    int   index;
    box_t box;
    index = y * probes + k;
    if (!boxes[pid][index].done) begin
      make_box(pid, k, y, box);
      boxes[pid][index] = box;
    end
    return boxes[pid][index];
  endfunction

  function automatic bit meets_grown(box_t box, int x0, int x1, int y0, int y1);
    return !box.none && !box.gempty && x0 <= box.gx1 && x1 >= box.gx0 && y0 <= box.gy1
        && y1 >= box.gy0;
  endfunction

  function automatic bit in_grown(box_t box, int tx, int ty);
    return meets_grown(box, 8 * tx, 8 * tx + 7, 8 * ty, 8 * ty + 7);
  endfunction

  function automatic int box_tiles(int x0, int x1, int y0, int y1, bit empty);
    if (empty) return 0;
    return tile_span(x0, x1) * tile_span(y0, y1);
  endfunction

  // ==========================================================================
  // Run state
  // ==========================================================================
  longint cycle;
  longint errors;
  longint case_errors;
  int     messages;
  int     run_seed;
  bit     in_frame;
  int     frame_index;
  int     frame_lines_cur;

  // Pose table and mailbox as the testbench sees them
  int     latched_count;
  int     slice_pose        [MaxSlices];
  int     committed_id;
  int     prev_committed_id;
  longint last_commit_time;

  typedef struct {
    longint when;
    int     restart_line;
    longint count[CACHE_HALVES];
  } commit_t;

  commit_t commits          [           $];

  // Demand position and driver
  bit      demand_on;
  bit      demand_done;
  int      dq_line;
  int      dq_qx;
  longint  demand_pos;
  int      demand_line_done;
  int      cg_stall;
  longint  quads_accepted;
  longint  first_quad_time;
  longint  last_quad_time;
  int      need_ptr;
  int      need_ptr_line;

  // Frame control requests from the sequence
  bit      cmd_flush;
  int      cmd_commit;
  bit      flush_second;
  longint  latch0_time;
  bit      latch_req;
  int      commit_req;
  bit      abort_req;
  bit      reset_pending;
  bit      since_reset;
  int      stall_req;

  // Directory and header cache models
  int      cap_left;
  int      stall_left;
  longint  excl_from;
  longint  excl_until;
  longint  excl_d;
  longint  cover_until;
  int      hold_left;
  bit      jump_on;
  int      jump_at;
  longint  jumps_done;
  bit      resumed          [CACHE_HALVES];
  longint  hdr_in_stall;
  longint  hdr_stall_max;

  // Mesh residency
  int      rows_loaded;
  longint  next_row_time;

  // Per tile and sector records of the frame
  longint  tile_time        [          ];
  longint  tile_first_time  [          ];
  longint  tile_first_d     [          ];
  longint  tile_index       [          ];
  longint  sector_time      [          ];
  int      recent_sectors   [           $];
  longint  accept_count     [CACHE_HALVES];

  // Port history
  bit      prev_valid       [CACHE_HALVES];
  bit      prev_ready       [CACHE_HALVES];
  int      prev_tx          [CACHE_HALVES];
  int      prev_ty          [CACHE_HALVES];
  longint  offer_time       [CACHE_HALVES];
  longint  offer_d          [CACHE_HALVES];
  longint  hdr_offer_time;
  longint  hdr_offer_d;
  bit      prev_hdr_valid;
  bit      prev_hdr_ready;
  int      prev_hdr_tx;
  int      prev_hdr_ty;
  bit      prev_abort;
  bit      prev_rst_n;

  // Results of the scenario
  longint  lookups;
  longint  lookups_frame;
  longint  dups_frame;

  // Directory drops: the first acceptance of a chosen tile, or any walk
  // acceptance with drop_repeat set, is reported back as dropped, and only a
  // later acceptance counts as its request. A retry can be dropped again.
  typedef struct {
    longint due;
    int     half;
    int     tx;
    int     ty;
    bit     hold;
  } drop_t;

  drop_t  drop_line   [ $];
  bit     dropped_once[];
  longint drops;
  longint drops_frame;

  // Retry buffer of each half, modelled clock by clock from the rules of the
  // specification. The port must show exactly the retry that the model puts
  // on it.
  localparam int unsigned RetryDepth = 4;
  localparam int unsigned SentDepth = 8;
  localparam int unsigned NearCommitQuads = 48;
  localparam int unsigned HeldQuads = 16;

  // Why a dropped tile was left to the demand path
  typedef enum int {
    LEFT_NONE,
    LEFT_TWICE,
    LEFT_REACHED,
    LEFT_LOST,
    LEFT_CLEARED
  } left_e;

  typedef struct {
    int     tx;
    int     ty;
    longint offset;
    bit     retry;
    bit     stale;
  } sent_t;

  typedef struct {
    int     tx;
    int     ty;
    longint offset;
    longint pin;
    longint due;
  } entry_t;

  sent_t  model_sent      [CACHE_HALVES] [$];
  entry_t model_buffer    [CACHE_HALVES] [$];
  bit     model_on        [CACHE_HALVES];
  entry_t model_port      [CACHE_HALVES];
  bit     report_valid    [CACHE_HALVES];
  int     report_tx       [CACHE_HALVES];
  int     report_ty       [CACHE_HALVES];
  longint report_pin      [CACHE_HALVES];
  bit     retry_now       [CACHE_HALVES];
  longint retire_count;
  longint retire_prev;
  int     prev_retry_hits;
  int     prev_lost;
  left_e  tile_left       [          ];
  longint retries_offered;
  longint retries_taken;
  longint retries_lost;
  longint retries_reached;
  longint retries_late;
  longint retries_cleared;
  longint stale_reports;
  longint cleared_cause   [         1:3];
  bit     left_counted    [          ];
  longint retries_twice;
  longint entries_again;
  longint retry_delay_max;
  longint cover_left;
  longint probe_left;
  int     prev_hits;
  longint headers;
  longint headers_frame;
  longint outside;
  longint behind_in_stall;
  longint behind_outside;
  longint cover_checked;
  longint cover_missed;
  longint cover_excluded;
  longint probe_checked;
  longint probe_missed;
  longint margin_min;
  longint margin_short;
  real    walk_rate;
  real    demand_rate;
  real    walk_rate_min;
  real    demand_rate_max;
  bit     rate_measured;

  // ==========================================================================
  // Reporting
  // ==========================================================================
  function automatic void fail(string text);
    errors++;
    case_errors++;
    if (messages < MaxMessages) begin
      $display("ERROR %s frame %0d cycle %0d D %0d: %s", case_name, frame_index, cycle, demand_pos,
               text);
    end
    messages++;
  endfunction

  // ==========================================================================
  // Pose rules
  // ==========================================================================
  function automatic int pose_for_line(int y);
    int s;
    s = y / SLICE_LINES;
    if (s < latched_count) return slice_pose[s];
    return committed_id;
  endfunction

  // Finds a probe below the lead bound at the start of the offer whose grown
  // box meets the texel rectangle. Probes
  // below the demand position are searched last and reported as behind. A
  // request held through a long stall can come from a probe that was ahead
  // when the stall began, so the search then reaches back from that point.
  function automatic int find_probe(int x0, int x1, int y0, int y1, longint offer,
                                    longint offer_pos, output bit behind, input bit lowest = 1'b0);
    longint bound;
    int     top;
    int     here;
    int     floor_index;
    bit     grace;
    behind = 1'b0;
    bound = offer_pos + lead_pix;
    top = int'((bound + 7) / 8) - 1;
    if (top > need_lines * probes - 1) top = need_lines * probes - 1;
    if (top > vact * probes - 1) top = vact * probes - 1;
    here = int'(demand_pos / 8);
    floor_index = int'((excluded() ? excl_d : demand_pos) / 8) - BehindLines * probes;
    if (floor_index < 0) floor_index = 0;
    grace = offer <= last_commit_time + GraceClocks;
    for (int step = 0; step <= top - floor_index; step++) begin
      int index;
      int y;
      int k;
      int pid;
      index = lowest ? floor_index + step : top - step;
      y = index / probes;
      k = index % probes;
      pid = pose_for_line(y);
      if (meets_grown(
              get_box(pid, k, y), x0, x1, y0, y1
          ) || (grace && meets_grown(
              get_box(prev_committed_id, k, y), x0, x1, y0, y1
          ))) begin
        behind = index < here;
        return index;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Demand checks
  // ==========================================================================
  function automatic bit excluded();
    return cycle >= excl_from && cycle <= excl_until;
  endfunction

  // A jump lets the walk regain its lead while demand pauses, so the
  // footprint and box checks resume with the first quad after the pause
  function automatic bit cover_paused();
    return cycle >= excl_from && cycle <= cover_until;
  endfunction

  function automatic bit last_restart(int y, output commit_t found);
    bit seen;
    seen = 1'b0;
    foreach (commits[c]) begin
      if (commits[c].restart_line <= y && commits[c].when <= cycle) begin
        found = commits[c];
        seen  = 1'b1;
      end
    end
    return seen;
  endfunction

  // Every tile of the shrunk box is requested for the probe or dropped by
  // one of the two filters
  function automatic void check_probe(int k, int y);
    box_t    box;
    box_t    above;
    commit_t epoch;
    bit      has_epoch;
    int      pid;
    pid = pose_for_line(y);
    box = get_box(pid, k, y);
    if (!box.required || box.sempty) return;
    has_epoch = last_restart(y, epoch);
    if (y > 0) above = get_box(pose_for_line(y - 1), k, y - 1);
    probe_checked++;
    for (int ty = box.sy0 >>> 3; ty <= box.sy1 >>> 3; ty++) begin
      for (int tx = box.sx0 >>> 3; tx <= box.sx1 >>> 3; tx++) begin
        int idx;
        int half;
        bit ok;
        idx  = ty * tiles_x + tx;
        half = tx % 2;
        ok   = tile_time[idx] >= 0 && tile_time[idx] < cycle;
        if (ok && has_epoch) begin
          ok = tile_time[idx] >= epoch.when || epoch.count[half] - tile_index[idx] < RecentWindow;
        end
        if (!ok && y > 0 && !(has_epoch && epoch.restart_line == y)) begin
          ok = in_grown(above, tx, ty);
        end
        if (!ok && tile_left[idx] != LEFT_NONE) begin
          ok = 1'b1;
          if (!left_counted[idx]) probe_left++;
          left_counted[idx] = 1'b1;
        end
        if (!ok) begin
          probe_missed++;
          fail($sformatf(
               "probe (%0d, %0d) pose %0d: tile (%0d, %0d) of the shrunk box not requested",
               k,
               y,
               pid,
               tx,
               ty
               ));
        end
      end
    end
  endfunction

  // Reference model footprint: each tile is requested before the quad that
  // first needs it is taken
  function automatic void check_cover(int y, int qx, bit skip);
    int pid;
    pid = slice_pose[y/SLICE_LINES];
    if (need_ptr_line != y) begin
      need_ptr_line = y;
      need_ptr = need_start[pid][y];
    end
    while (need_ptr < need_start[pid][y+1] && need_x[pid][need_ptr] < 4 * qx + 4) begin
      int     idx;
      longint margin;
      idx = need_tile[pid][need_ptr];
      need_ptr++;
      if (skip) begin
        cover_excluded++;
        continue;
      end
      cover_checked++;
      if ((tile_time[idx] < 0 || tile_time[idx] >= cycle) && tile_left[idx] != LEFT_NONE) begin
        if (!left_counted[idx]) cover_left++;
        left_counted[idx] = 1'b1;
        continue;
      end
      if (tile_time[idx] < 0 || tile_time[idx] >= cycle) begin
        cover_missed++;
        fail($sformatf(
             "line %0d pixel %0d: tile (%0d, %0d) of the footprint not requested",
             y,
             need_x[pid][need_ptr-1],
             idx % tiles_x,
             idx / tiles_x
             ));
        continue;
      end
      margin = longint'(y) * width + need_x[pid][need_ptr-1] - tile_first_d[idx];
      if (y > lead && commits.size() == 0) begin
        if (margin < margin_min) margin_min = margin;
        if (margin < lead_pix - LeadSlack) margin_short++;
      end
    end
  endfunction

  // ==========================================================================
  // Retry buffer model
  // ==========================================================================
  function automatic void leave(int tx, int ty, left_e reason);
    tile_left[ty*tiles_x+tx] = reason;
    case (reason)
      LEFT_REACHED: retries_reached++;
      LEFT_LOST:    retries_lost++;
      LEFT_CLEARED: retries_cleared++;
      default:      ;
    endcase
  endfunction

  // Cause 1 is a frame end, 2 an abort and 3 a move of the walk. Entries
  // emptied at a frame end are not marked, because the next frame has begun.
  function automatic void model_clear(int cause);
    for (int h = 0; h < CACHE_HALVES; h++) begin
      if (cause != 0) cleared_cause[cause] += model_buffer[h].size();
      if (cause == 1) begin
        retries_cleared += model_buffer[h].size();
      end else if (cause != 0) begin
        foreach (model_buffer[h][e])
        leave(model_buffer[h][e].tx, model_buffer[h][e].ty, LEFT_CLEARED);
      end
      model_sent[h].delete();
      model_buffer[h].delete();
      model_on[h] = 1'b0;
      report_valid[h] = 1'b0;
    end
  endfunction

  // The port of each half in this clock, against the model
  function automatic void retry_port();
    for (int h = 0; h < CACHE_HALVES; h++) begin
      retry_now[h] = model_on[h];
      if (dut.u_issue.offer_retry[h] != model_on[h]) begin
        fail($sformatf(
             "half %0d: retry on the port is %0d, the model has %0d",
             h,
             dut.u_issue.offer_retry[h],
             model_on[h]
             ));
      end else if (model_on[h] && (int'(pref_if.tile_tx[h]) != model_port[h].tx
                                   || int'(pref_if.tile_ty[h]) != model_port[h].ty)) begin
        fail($sformatf(
             "half %0d: retry of tile (%0d, %0d), the model offers (%0d, %0d)",
             h,
             pref_if.tile_tx[h],
             pref_if.tile_ty[h],
             model_port[h].tx,
             model_port[h].ty
             ));
      end
    end
  endfunction

  // One clock of the buffer: a report registered in the last clock is matched
  // to its lookup, entries that demand has reached leave, the oldest due entry
  // takes a free port, and the report joins behind the rest. Demand position
  // and retire count are those of this clock and the last.
  function automatic void retry_step(longint d_now);
    bit moved;
    bit live;
    int taken;
    int lost;
    moved = dut.jump;
    live  = frame_if.run && !frame_if.abort;
    taken = 0;
    lost  = 0;
    if (frame_if.abort) begin
      model_clear(2);
      prev_retry_hits = 0;
      prev_lost = 0;
      return;
    end
    for (int h = 0; h < CACHE_HALVES; h++) begin
      bit     accept;
      bit     port_free;
      bit     hit;
      bit     load;
      int     found;
      int     chosen;
      sent_t  matched;
      entry_t kept      [$];
      entry_t loaded;
      accept = pref_if.tile_valid[h] && pref_if.tile_ready[h];

      // Report against the lookups, oldest first
      found  = -1;
      if (report_valid[h]) begin
        foreach (model_sent[h][e]) begin
          if (found < 0 && model_sent[h][e].tx == report_tx[h]
              && model_sent[h][e].ty == report_ty[h]) begin
            found = e;
          end
        end
      end
      hit = found >= 0;
      if (hit) begin
        matched = model_sent[h][found];
        for (int e = 0; e <= found; e++) void'(model_sent[h].pop_front());
      end

      // Entries that demand has reached, and the oldest due one
      port_free = !pref_if.tile_valid[h] || accept;
      chosen = -1;
      foreach (model_buffer[h][e]) begin
        bit gone;
        gone = model_buffer[h][e].offset <= d_now;
        if (!gone && retire_prev > model_buffer[h][e].pin) begin
          if (model_buffer[h][e].due < 0) model_buffer[h][e].due = cycle;
          if (chosen < 0 && live && !moved && port_free) chosen = e;
        end
        if (gone) begin
          if (model_buffer[h][e].due >= 0) retries_late++;
          leave(model_buffer[h][e].tx, model_buffer[h][e].ty, LEFT_REACHED);
        end else if (e == chosen) begin
          loaded = model_buffer[h][e];
        end else begin
          kept.push_back(model_buffer[h][e]);
        end
      end
      load = chosen >= 0;

      // The report joins the buffer
      if (hit && !matched.retry) begin
        if (matched.stale || moved) begin
          leave(report_tx[h], report_ty[h], LEFT_CLEARED);
          stale_reports++;
        end else if (matched.offset <= d_now) begin
          leave(report_tx[h], report_ty[h], LEFT_REACHED);
        end else begin
          if (kept.size() == RetryDepth) begin
            leave(kept[0].tx, kept[0].ty, LEFT_LOST);
            void'(kept.pop_front());
            lost++;
          end
          if (tile_left[report_ty[h]*tiles_x+report_tx[h]] inside {LEFT_LOST, LEFT_REACHED}) begin
            entries_again++;
          end
          kept.push_back('{report_tx[h], report_ty[h], matched.offset, report_pin[h], -1});
        end
      end

      // Lookups taken in this clock
      if (accept) begin
        sent_t item;
        item.tx = int'(pref_if.tile_tx[h]);
        item.ty = int'(pref_if.tile_ty[h]);
        item.offset = model_on[h] ? model_port[h].offset
            : longint'(dut.u_issue.offer_y[h]) * width + 8 * longint'(dut.u_issue.offer_k[h]);
        item.retry = model_on[h];
        item.stale = moved;
        model_sent[h].push_back(item);
        if (model_sent[h].size() > SentDepth) void'(model_sent[h].pop_front());
        if (model_on[h]) taken++;
      end
      if (moved) begin
        foreach (model_sent[h][e]) model_sent[h][e].stale = 1'b1;
        foreach (kept[e]) leave(kept[e].tx, kept[e].ty, LEFT_CLEARED);
        cleared_cause[3] += kept.size();
        kept.delete();
      end
      model_buffer[h] = kept;

      // Port
      if (load) begin
        longint delay;
        delay = cycle + 1 - loaded.due;
        if (delay > retry_delay_max) retry_delay_max = delay;
        model_on[h]   = 1'b1;
        model_port[h] = loaded;
        retries_offered++;
      end else if (accept && model_on[h]) begin
        model_on[h] = 1'b0;
      end

      // Report of this clock, taken at its end
      report_valid[h] = pref_if.tile_drop[h];
      report_tx[h]    = int'(pref_if.drop_tx[h]);
      report_ty[h]    = int'(pref_if.drop_ty[h]);
      report_pin[h]   = longint'(pref_if.drop_seq[h]);
    end

    // Counter events, registered one clock later
    if (int'(cnt_pf_retry) != prev_retry_hits) begin
      fail($sformatf(
           "cnt_pf_retry %0d after %0d retries were accepted", cnt_pf_retry, prev_retry_hits));
    end
    if (int'(cnt_pf_retry_lost) != prev_lost) begin
      fail($sformatf(
           "cnt_pf_retry_lost %0d after %0d entries were discarded", cnt_pf_retry_lost, prev_lost));
    end
    prev_retry_hits = taken;
    prev_lost = lost;
  endfunction

  // The probe that a walk lookup carries holds its tile in the grown box
  function automatic void check_offset(int h, int tx, int ty);
    int y;
    int k;
    bit grace;
    y = int'(dut.u_issue.offer_y[h]);
    k = int'(dut.u_issue.offer_k[h]);
    if (y >= need_lines || k >= probes) begin
      fail($sformatf("tile (%0d, %0d) carries probe (%0d, %0d) outside the walk", tx, ty, k, y));
      return;
    end
    grace = offer_time[h] <= last_commit_time + GraceClocks;
    if (!in_grown(
            get_box(pose_for_line(y), k, y), tx, ty
        ) && !(grace && in_grown(
            get_box(prev_committed_id, k, y), tx, ty
        ))) begin
      fail($sformatf("tile (%0d, %0d) not in the box of its probe (%0d, %0d)", tx, ty, k, y));
    end
  endfunction

  // Lookups taken shortly before a pose commit are all dropped. The reports
  // of the earlier ones wait in the buffer at the restart, and those of the
  // last ones are held until the walk has restarted, so they must be
  // ignored. Returns 1 for a drop and 2 for a held drop.
  function automatic int near_commit();
    longint here;
    here = longint'(dq_line) * hact + dq_qx;
    foreach (commit_events[e]) begin
      longint at;
      at = longint'(commit_events[e].line) * hact + commit_events[e].qx;
      if (commit_events[e].frame == frame_index && at >= here) begin
        if (at < here + HeldQuads) return 2;
        if (at < here + NearCommitQuads) return 1;
      end
    end
    return 0;
  endfunction

  // Pin of a dropped lookup: the newest quad issued, a quad still in the
  // sample queue, or one already retired
  function automatic longint draw_pin();
    longint newest;
    int     pick;
    if (quads_accepted == 0) return 0;
    newest = quads_accepted - 1;
    pick   = $urandom_range(99);
    if (pick < 60 || newest <= retire_count) return newest;
    if (pick < 85) return retire_count + longint'($urandom_range(int'(newest - retire_count)));
    return longint'($urandom_range(int'(retire_count)));
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  task automatic monitor();
    int hits;

    // Reset
    if (!rst_n) begin
      if (!prev_rst_n && (pref_if.tile_valid != 0 || pref_if.hdr_valid)) begin
        fail("request offered in reset");
      end
      for (int h = 0; h < CACHE_HALVES; h++) prev_valid[h] = 1'b0;
      prev_hdr_valid = 1'b0;
      prev_hits = -1;
      since_reset = 1'b1;
      model_clear(0);
      prev_retry_hits = 0;
      prev_lost = 0;
      retire_prev = 0;
      return;
    end
    if (since_reset && !frame_if.flush && (pref_if.tile_valid != 0 || pref_if.hdr_valid)) begin
      fail("request after reset before the first flush");
    end

    // Flush cycle
    if (frame_if.flush) begin
      since_reset = 1'b0;
      prev_hits   = -1;
      for (int h = 0; h < CACHE_HALVES; h++) prev_valid[h] = 1'b0;
      prev_hdr_valid = 1'b0;
      retry_port();
      model_clear(1);
      prev_retry_hits = 0;
      prev_lost = 0;
      retire_prev = 0;
      return;
    end

    // Retry buffer, before the demand of this clock moves D
    retry_port();
    retry_step(demand_pos);
    retire_prev = longint'(retire_if.retired);

    // Demand
    if (in_frame && demand_if.valid && demand_if.ready) begin
      int line;
      int qx;
      line = int'(demand_if.data.line);
      qx   = int'(demand_if.data.qx);
      if (line != dq_line || qx != dq_qx) fail("demand driver out of step");
      if (quads_accepted == 0) begin
        first_quad_time = cycle;
        measure_walk();
      end
      quads_accepted++;
      last_quad_time = cycle;
      demand_pos = longint'(line) * width + 4 * qx + 4;
      if (lead != 0) begin
        check_cover(line, qx, cover_paused());
        if (qx % 2 == 0 && !cover_paused()) check_probe(qx / 2, line);
      end
      if (qx == 0) demand_events(line);
      quad_events(line, qx);
      dq_qx++;
      if (dq_qx == hact) begin
        dq_qx = 0;
        dq_line++;
        if (dq_line == frame_lines_cur) demand_done = 1'b1;
      end
    end

    // Tile ports
    hits = 0;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      int tx;
      int ty;
      tx = int'(pref_if.tile_tx[h]);
      ty = int'(pref_if.tile_ty[h]);
      if (prev_valid[h] && !prev_ready[h] && !frame_if.abort && !prev_abort
          && (!pref_if.tile_valid[h] || tx != prev_tx[h] || ty != prev_ty[h])) begin
        fail($sformatf(
             "half %0d request (%0d, %0d) withdrawn or changed before ready",
             h,
             prev_tx[h],
             prev_ty[h]
             ));
      end
      if (pref_if.tile_valid[h]) begin
        bit new_offer;
        new_offer = !(prev_valid[h] && !prev_ready[h]) || tx != prev_tx[h] || ty != prev_ty[h];
        if (new_offer) begin
          offer_time[h] = cycle;
          offer_d[h] = demand_pos;
        end
        if (prev_abort) fail($sformatf("half %0d request after abort", h));
        if (lead == 0) fail($sformatf("half %0d request with LEAD 0", h));
        if (tx % 2 != h) fail($sformatf("tile (%0d, %0d) offered to half %0d", tx, ty, h));
        if (tx >= tiles_x || ty >= tiles_y) begin
          fail($sformatf("tile (%0d, %0d) outside the image", tx, ty));
        end else if (new_offer) begin
          int sector;
          sector = (ty / HDR_BLOCK_ROWS) * ((tiles_x + 7) / 8) + tx / HDR_BLOCK_COLS;
          if (sector_time[sector] < 0 || sector_time[sector] >= cycle) begin
            fail($sformatf("tile (%0d, %0d) offered without an earlier header prefetch", tx, ty));
          end
        end
      end
      if (pref_if.tile_valid[h] && pref_if.tile_ready[h] && tx < tiles_x && ty < tiles_y) begin
        int idx;
        int near;
        idx = ty * tiles_x + tx;
        if (retry_now[h]) begin
          retries_taken++;
          if (drop_again_pct > 0 && $urandom_range(99) < drop_again_pct) begin
            tile_left[idx] = LEFT_TWICE;
            retries_twice++;
            drops++;
            drops_frame++;
            lookups++;
            lookups_frame++;
            drop_line.push_back('{due: cycle + DropClocks, half: h, tx: tx, ty: ty, hold: 0});
          end else begin
            accept_retry(tx, ty);
          end
        end else begin
          accept_count[h]++;
          tile_index[idx] = accept_count[h];
          check_offset(h, tx, ty);
          near = near_commit();
          if (drop_pct > 0 && (drop_repeat != 0 || !dropped_once[idx]) && (near != 0 || $urandom_range(
                  99
              ) < drop_pct)) begin
            dropped_once[idx] = 1'b1;
            drops++;
            drops_frame++;
            lookups++;
            lookups_frame++;
            drop_line.push_back('{due: cycle + DropClocks, half: h, tx: tx, ty: ty,
                                hold: near == 2});
          end else begin
            accept_tile(h, tx, ty);
          end
        end
        hits++;
      end
      prev_valid[h] = pref_if.tile_valid[h];
      prev_ready[h] = pref_if.tile_ready[h];
      prev_tx[h] = tx;
      prev_ty[h] = ty;
    end

    // Counter events, registered one clock after the lookups
    if (prev_hits >= 0 && int'(cnt_pf_lookup) != prev_hits) begin
      fail($sformatf("cnt_pf_lookup %0d after %0d lookups were accepted", cnt_pf_lookup, prev_hits
           ));
    end
    prev_hits = hits;
    dups_frame += cnt_pf_duplicate;

    // Header port
    if (prev_hdr_valid && !prev_hdr_ready && !frame_if.abort && !prev_abort
        && (!pref_if.hdr_valid || int'(pref_if.hdr_tx) != prev_hdr_tx
            || int'(pref_if.hdr_ty) != prev_hdr_ty)) begin
      fail("header prefetch withdrawn or changed before ready");
    end
    if (pref_if.hdr_valid) begin
      if (!(prev_hdr_valid && !prev_hdr_ready) || int'(pref_if.hdr_tx) != prev_hdr_tx
          || int'(pref_if.hdr_ty) != prev_hdr_ty) begin
        hdr_offer_time = cycle;
        hdr_offer_d = demand_pos;
      end
      if (prev_abort) fail("header prefetch after abort");
      if (lead == 0) fail("header prefetch with LEAD 0");
    end
    if (pref_if.hdr_valid && pref_if.hdr_ready) accept_header();
    prev_hdr_valid = pref_if.hdr_valid;
    prev_hdr_ready = pref_if.hdr_ready;
    prev_hdr_tx = int'(pref_if.hdr_tx);
    prev_hdr_ty = int'(pref_if.hdr_ty);
  endtask

  task automatic accept_tile(int h, int tx, int ty);
    int idx;
    int found;
    int lowest;
    bit behind;
    idx = ty * tiles_x + tx;
    lookups++;
    lookups_frame++;
    found = find_probe(8 * tx, 8 * tx + 7, 8 * ty, 8 * ty + 7, offer_time[h], offer_d[h], behind);
    if (found < 0) begin
      outside++;
      fail($sformatf(
           "tile (%0d, %0d) in no probe box between the demand position and the lead", tx, ty));
    end else if (excluded()) begin
      if (behind) behind_in_stall++;

      // Held requests drain first, then the walk goes on from the skip point
      lowest = find_probe(8 * tx, 8 * tx + 7, 8 * ty, 8 * ty + 7, offer_time[h], offer_d[h], behind,
                          1'b1);
      if (longint'(lowest) * 8 >= demand_pos - 2 * width) begin
        resumed[h] = 1'b1;
      end else if (resumed[h] && longint'(found) * 8 < demand_pos - 2 * width) begin
        fail($sformatf(
             "half %0d: tile (%0d, %0d) from a skipped probe after the walk resumed", h, tx, ty));
      end
    end else if (behind) begin
      behind_outside++;
      fail($sformatf("tile (%0d, %0d) only in probes behind the demand position", tx, ty));
    end
    if (tile_first_time[idx] < 0) begin
      tile_first_time[idx] = cycle;
      tile_first_d[idx] = demand_pos;
    end
    tile_time[idx] = cycle;
    tile_left[idx] = LEFT_NONE;
  endtask

  // A retry repeats a lookup whose probe was checked when it was first taken
  task automatic accept_retry(int tx, int ty);
    int idx;
    idx = ty * tiles_x + tx;
    lookups++;
    lookups_frame++;
    if (tile_first_time[idx] < 0) begin
      tile_first_time[idx] = cycle;
      tile_first_d[idx] = demand_pos;
    end
    tile_time[idx] = cycle;
    tile_left[idx] = LEFT_NONE;
  endtask

  task automatic accept_header();
    int tx;
    int ty;
    int sector;
    int found;
    bit behind;
    tx = int'(pref_if.hdr_tx);
    ty = int'(pref_if.hdr_ty);
    headers++;
    headers_frame++;
    if (stall_left > 0) hdr_in_stall++;
    if (tx >= tiles_x || ty >= tiles_y) begin
      fail($sformatf("header prefetch names tile (%0d, %0d) outside the image", tx, ty));
      return;
    end
    found = find_probe(
        64 * (tx / HDR_BLOCK_COLS),
        64 * (tx / HDR_BLOCK_COLS) + 63,
        32 * (ty / HDR_BLOCK_ROWS),
        32 * (ty / HDR_BLOCK_ROWS) + 31,
        hdr_offer_time,
        hdr_offer_d,
        behind
    );
    if (found < 0) begin
      outside++;
      fail($sformatf("header sector of tile (%0d, %0d) meets no walkable probe box", tx, ty));
    end
    sector = (ty / HDR_BLOCK_ROWS) * ((tiles_x + 7) / 8) + tx / HDR_BLOCK_COLS;
    foreach (recent_sectors[r]) begin
      if (recent_sectors[r] == sector) begin
        fail($sformatf(
             "header sector of tile (%0d, %0d) sent again within %0d sectors", tx, ty, SectorWindow
             ));
      end
    end
    recent_sectors.push_back(sector);
    if (recent_sectors.size() > SectorWindow) void'(recent_sectors.pop_front());
    sector_time[sector] = cycle;
  endtask

  // Walk rate from the footprint lines completed before the first quad
  function automatic void measure_walk();
    longint done_at[];
    int     pid;
    int     first;
    int     last;
    if (lead < 3) return;
    pid = slice_pose[0];
    first = 1;
    last = lead - 1;
    done_at = new[lead];
    for (int y = first; y <= last; y++) begin
      done_at[y] = -1;
      for (int e = need_start[pid][y]; e < need_start[pid][y+1]; e++) begin
        longint t;
        t = tile_first_time[need_tile[pid][e]];
        if (t < 0) return;
        if (t > done_at[y]) done_at[y] = t;
      end
    end
    if (done_at[last] > done_at[first]) begin
      walk_rate = real'((last - first) * width) / real'(done_at[last] - done_at[first]);
      rate_measured = 1'b1;
    end
  endfunction

  // Latches, commits, stalls and aborts tied to the demand position
  function automatic void demand_events(int line);
    if ((line + 2) % SLICE_LINES == 0 && (line + 2) / SLICE_LINES == latched_count
        && line + 2 < vact) begin
      latch_req = 1'b1;
    end
    foreach (stall_events[e]) begin
      if (stall_events[e].frame == frame_index && stall_events[e].line == line) begin
        stall_req = stall_events[e].value;
      end
    end
    foreach (abort_events[e]) begin
      if (abort_events[e].frame == frame_index && abort_events[e].line == line) begin
        abort_req = 1'b1;
      end
    end
    foreach (reset_events[e]) begin
      if (reset_events[e].frame == frame_index && reset_events[e].line == line) begin
        reset_pending = 1'b1;
        demand_on = 1'b0;
        demand_done = 1'b1;
      end
    end
  endfunction

  // Commits and jumps tied to one quad
  function automatic void quad_events(int line, int qx);
    foreach (commit_events[e]) begin
      if (commit_events[e].frame == frame_index && commit_events[e].line == line
          && commit_events[e].qx == qx) begin
        commit_req = commit_events[e].value;
        hold_left  = commit_events[e].hold;
      end
    end
    foreach (jump_events[e]) begin
      if (jump_events[e].frame != frame_index) continue;
      if (!jump_on && jump_events[e].line == line && jump_events[e].qx == qx) begin
        jump_on      = 1'b1;
        jump_at      = e;
        stall_left   = JumpStallClocks;
        excl_from    = cycle + 1;
        excl_until   = OpenEnd;
        cover_until  = OpenEnd;
        excl_d       = demand_pos;
        resumed[0]   = 1'b0;
        resumed[1]   = 1'b0;
        hdr_in_stall = 0;
      end else if (jump_on && jump_at == e && jump_events[e].to_line == line
                   && jump_events[e].to_qx == qx) begin
        end_jump(jump_events[e].hold);
      end
    end
  endfunction

  // The walk lands on the first probe at or after D, and that line starts
  // afresh, with no line filter from the line above
  function automatic void end_jump(int hold);
    commit_t record;
    longint  landing;
    jump_on             = 1'b0;
    stall_left          = 1;
    hold_left           = hold;
    cover_until         = cycle;
    excl_until          = cycle + (lead_pix + 2 * width) / 2;
    landing             = (demand_pos + 7) / 8 * 8;
    record.when         = cycle + 1;
    record.restart_line = int'(landing / width);
    for (int h = 0; h < CACHE_HALVES; h++) record.count[h] = accept_count[h];
    commits.push_back(record);
    jumps_done++;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  task automatic do_latch(int s);
    pose[s%2].hom <= pose_committed.hom;
    pose[s%2].tag <= POSE_TAG_W'(s);
    slice_pose[s] = committed_id;
    latched_count = s + 1;
    slices_latched <= SLICE_W'(s + 1);
    slice_latch    <= 1'b1;
    latch_slice    <= SLICE_W'(s);
  endtask

  task automatic do_commit(int id);
    commit_t record;
    prev_committed_id = committed_id;
    committed_id = id;
    pose_committed.hom <= pose_list[id];
    pose_committed.tag <= POSE_TAG_W'(id + 1);
    pose_commit <= 1'b1;
    last_commit_time = cycle + 1;
    if (in_frame) begin
      record.when = cycle + 1;
      record.restart_line = SLICE_LINES * latched_count;
      for (int h = 0; h < CACHE_HALVES; h++) record.count[h] = accept_count[h];
      commits.push_back(record);
    end
  endtask

  task automatic start_frame_state();
    tile_time = new[tiles_x * tiles_y];
    tile_first_time = new[tiles_x * tiles_y];
    tile_first_d = new[tiles_x * tiles_y];
    tile_index = new[tiles_x * tiles_y];
    sector_time = new[((tiles_x + 7) / 8) * ((tiles_y + 3) / 4)];
    dropped_once = new[tiles_x * tiles_y];
    tile_left = new[tiles_x * tiles_y];
    left_counted = new[tiles_x * tiles_y];
    drop_line.delete();
    retire_count = 0;
    foreach (tile_time[i]) begin
      tile_time[i] = -1;
      tile_first_time[i] = -1;
    end
    foreach (sector_time[i]) sector_time[i] = -1;
    recent_sectors.delete();
    commits.delete();
    latched_count = 0;
    demand_pos = 0;
    dq_line = 0;
    dq_qx = 0;
    demand_done = 1'b0;
    demand_on = 1'b1;
    quads_accepted = 0;
    need_ptr_line = -1;
    lookups_frame = 0;
    drops_frame = 0;
    headers_frame = 0;
    dups_frame = 0;
    rows_loaded = 0;
    next_row_time = cycle + 200;
    latch0_time = cycle + longint'(blank_lines - 2) * line_clocks;
    excl_from = -1;
    excl_until = -2;
    cover_until = -2;
    hold_left = 0;
    jump_on = 1'b0;
    in_frame = 1'b1;
  endtask

  task automatic drive();
    int release_row;

    // Frame control
    frame_if.flush <= 1'b0;
    if (!rst_n) begin
      frame_if.run   <= 1'b0;
      frame_if.abort <= 1'b0;
    end
    slice_latch <= 1'b0;
    pose_commit <= 1'b0;
    if (flush_second) begin
      flush_second = 1'b0;
      frame_if.run <= 1'b1;
    end
    if (cmd_flush) begin
      cmd_flush = 1'b0;
      frame_if.flush <= 1'b1;
      frame_if.run   <= 1'b0;
      frame_if.abort <= 1'b0;
      frame_if.frame <= frame_if.frame + 1'b1;
      slices_latched <= '0;
      flush_second = 1'b1;
      start_frame_state();
    end

    // Slice latch before a commit of the same clock
    if (in_frame && latched_count == 0 && cycle >= latch0_time) latch_req = 1'b1;
    if (latch_req) begin
      latch_req = 1'b0;
      if (in_frame && latched_count < MaxSlices) do_latch(latched_count);
    end
    if (commit_req >= 0) begin
      do_commit(commit_req);
      commit_req = -1;
    end else if (cmd_commit >= 0) begin
      do_commit(cmd_commit);
      cmd_commit = -1;
    end
    if (abort_req) begin
      abort_req = 1'b0;
      frame_if.abort <= 1'b1;
      frame_if.run   <= 1'b0;
      demand_on   = 1'b0;
      demand_done = 1'b1;
    end

    // Directory halves and header cache
    if (cap_left > 0) begin
      cap_left--;
    end else if (cap_per_10k > 0 && $urandom_range(9999) < cap_per_10k) begin
      cap_left = $urandom_range(cap_max, cap_min);
    end
    if (stall_req > 0) begin
      stall_left = stall_req;
      excl_from = cycle;
      excl_d = demand_pos;
      resumed[0] = 1'b0;
      resumed[1] = 1'b0;
      excl_until = cycle + stall_req + (lead_pix + 2 * width) / 2;
      cover_until = excl_until;
      hdr_in_stall = 0;
      stall_req = 0;
    end else if (stall_left > 0) begin
      stall_left--;
      if (stall_left == 0 && hdr_in_stall > hdr_stall_max) hdr_stall_max = hdr_in_stall;
    end
    for (int h = 0; h < CACHE_HALVES; h++) begin
      pref_if.tile_ready[h] <= cap_left == 0 && stall_left == 0 && $urandom_range(99) < ready_pct;
    end
    pref_if.tile_drop <= '0;
    if (frame_if.abort || !rst_n) drop_line.delete();
    if (drop_line.size() > 0 && drop_line[0].due <= cycle
        && (!drop_line[0].hold || last_commit_time > drop_line[0].due - DropClocks
            && cycle > last_commit_time)) begin
      pref_if.tile_drop[drop_line[0].half] <= 1'b1;
      pref_if.drop_tx[drop_line[0].half]   <= TILE_X_W'(drop_line[0].tx);
      pref_if.drop_ty[drop_line[0].half]   <= TILE_Y_W'(drop_line[0].ty);
      pref_if.drop_seq[drop_line[0].half]  <= QUAD_SEQ_W'(draw_pin());
      void'(drop_line.pop_front());
    end

    // The sampler retires a quad a clock at most, retire_lag quads behind
    // the cache, and drains the queue once demand has finished
    if (!rst_n) begin
      retire_count = 0;
    end else if (in_frame && !frame_if.abort
                 && retire_count < quads_accepted - (demand_done ? 0 : retire_lag)) begin
      retire_count++;
    end
    retire_if.retired <= QUAD_SEQ_W'(retire_count);
    pref_if.hdr_ready <= $urandom_range(99) < hdr_pct;

    // Demand quads
    if (hold_left > 0) hold_left--;
    if (cg_stall > 0) cg_stall--;
    else if (demand_pct < 100 && $urandom_range(999) < 2) cg_stall = $urandom_range(40, 10);
    demand_if.valid <= in_frame && demand_on && !demand_done && cg_stall == 0 && hold_left == 0
        && latched_count > dq_line / SLICE_LINES;
    demand_if.ready <= $urandom_range(99) < demand_pct;
    demand_if.data.frame <= frame_if.frame;
    demand_if.data.line <= OUT_Y_W'(dq_line);
    demand_if.data.qx <= OUT_QX_W'(dq_qx);
    demand_if.data.sof <= dq_line == 0 && dq_qx == 0;
    demand_if.data.eol <= dq_qx == hact - 1;

    // Mesh rows
    release_row = dq_line / cell_h;
    if (release_row > 63) release_row = 63;
    if (mesh_en != 0 && rows_loaded < MESH_CELLS && cycle >= next_row_time) begin
      rows_loaded++;
      next_row_time = cycle + RowClocks;
    end
    mesh_release <= MESH_IDX_W'(release_row);
    if (mesh_en == 0) begin
      mesh_if.rows_ready <= MESH_IDX_W'(MESH_CELLS);
    end else begin
      mesh_if.rows_ready <= MESH_IDX_W'((rows_loaded < release_row + 3) ? rows_loaded
                                                                         : release_row + 3);
    end
  endtask

  always @(posedge clk) begin
    monitor();
    drive();
    prev_abort = frame_if.abort;
    prev_rst_n = rst_n;
    cycle++;
  end

  // ==========================================================================
  // Mesh row buffer
  // ==========================================================================
  always @(posedge clk) begin
    if (mesh_if.scan_rd_en) begin
      int row;
      int col;
      row = int'(mesh_if.scan_rd_row);
      col = int'(mesh_if.scan_rd_col);
      if (row >= int'(mesh_if.rows_ready) || row > 63 || col > 64) begin
        fail(
            $sformatf(
            "scan read of mesh row %0d column %0d with rows_ready %0d", row, col, mesh_if.rows_ready
            ));
        mesh_if.scan_rd_top    <= mesh_vert_t'({$urandom, $urandom, $urandom});
        mesh_if.scan_rd_bottom <= mesh_vert_t'({$urandom, $urandom, $urandom});
      end else if (row < int'(mesh_release)) begin
        mesh_if.scan_rd_top    <= mesh_vert_t'({$urandom, $urandom, $urandom});
        mesh_if.scan_rd_bottom <= mesh_vert_t'({$urandom, $urandom, $urandom});
      end else begin
        mesh_if.scan_rd_top    <= verts[row][col];
        mesh_if.scan_rd_bottom <= verts[row+1][col];
      end
    end
  end

  // ==========================================================================
  // Scenario files
  // ==========================================================================
  task automatic load_case(string name);
    int    fd;
    string line;
    string key;
    int    values [10];
    string path;

    case_name = name;
    demand_pct = 74;
    drop_pct = 0;
    drop_again_pct = 0;
    drop_repeat = 0;
    retire_lag = 0;
    retry_bound = 0;
    cleared_by = 0;
    drops = 0;
    case_errors = 0;
    messages = 0;
    frame_lines.delete();
    frame_pose.delete();
    frame_lead.delete();
    reset_events.delete();
    commit_events.delete();
    stall_events.delete();
    jump_events.delete();
    abort_events.delete();
    num_poses = 0;
    path = {cases_dir, "/", name, "/case.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "src": void'($sscanf(line, "src %d %d", src_w, src_h));
        "disp": void'($sscanf(line, "disp %d %d %d %d", hact, vact, line_clocks, blank_lines));
        "border": void'($sscanf(line, "border %d", border_mode));
        "mesh": void'($sscanf(line, "mesh %d %d %d", mesh_en, cell_w, cell_h));
        "lead": void'($sscanf(line, "lead %d", lead));
        "ready": void'($sscanf(line, "ready %d %d", ready_pct, hdr_pct));
        "cap": void'($sscanf(line, "cap %d %d %d", cap_per_10k, cap_min, cap_max));
        "steady": void'($sscanf(line, "steady %d", steady));
        "demand": void'($sscanf(line, "demand %d", demand_pct));
        "drop": void'($sscanf(line, "drop %d %d %d", drop_pct, drop_again_pct, drop_repeat));
        "retire": void'($sscanf(line, "retire %d %d %d", retire_lag, retry_bound, cleared_by));
        "seed": void'($sscanf(line, "seed %d", case_seed));
        "need_lines": void'($sscanf(line, "need_lines %d", need_lines));
        "pose": begin
          void'($sscanf(
              line,
              "pose %d %d %d %d %d %d %d %d %d %d",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9]
          ));
          pose_list[values[0]] = '{
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9]
          };
          if (values[0] + 1 > num_poses) num_poses = values[0] + 1;
        end
        "frame": begin
          void'($sscanf(line, "frame %d %d %d %d", values[0], values[1], values[2], values[3]));
          frame_lines.push_back(values[1]);
          frame_pose.push_back(values[2]);
          frame_lead.push_back(values[3]);
        end
        "commit": begin
          values[3] = 0;
          values[4] = 0;
          void'($sscanf(
              line, "commit %d %d %d %d %d", values[0], values[1], values[2], values[3], values[4]
          ));
          commit_events.push_back('{values[0], values[1], values[2], values[3], values[4]});
        end
        "stall": begin
          void'($sscanf(line, "stall %d %d %d", values[0], values[1], values[2]));
          stall_events.push_back('{values[0], values[1], values[2], 0, 0});
        end
        "jump": begin
          void'($sscanf(
              line,
              "jump %d %d %d %d %d %d",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5]
          ));
          jump_events.push_back('{values[0], values[1], values[2], values[3], values[4], values[5]
                                });
        end
        "abort": begin
          void'($sscanf(line, "abort %d %d %d", values[0], values[1], values[2]));
          abort_events.push_back('{values[0], values[1], values[2], 0, 0});
        end
        "reset": begin
          void'($sscanf(line, "reset %d %d %d", values[0], values[1], values[2]));
          reset_events.push_back('{values[0], values[1], values[2], 0, 0});
        end
        "end": ;
        default: fail({"unknown key in case file: ", line});
      endcase
    end
    $fclose(fd);

    width    = 4 * hact;
    probes   = (hact + 1) / 2;
    tiles_x  = src_w / 8;
    tiles_y  = src_h / 8;
    lead_pix = longint'(lead) * width;

    // Mesh vertices
    begin
      mesh_vert_t flat[MESH_VERTS*MESH_VERTS];
      $readmemh({cases_dir, "/", name, "/mesh.hex"}, flat);
      for (int i = 0; i < MESH_VERTS; i++) begin
        for (int j = 0; j < MESH_VERTS; j++) verts[i][j] = flat[i*MESH_VERTS+j];
      end
    end

    // Footprints and box caches
    for (int p = 0; p < num_poses; p++) begin
      path = {cases_dir, "/", name, $sformatf("/need_%0d.txt", p)};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        fail({"cannot open ", path});
        return;
      end
      need_x[p].delete();
      need_tile[p].delete();
      need_start[p] = new[need_lines + 1];
      for (int y = 0; y < need_lines; y++) begin
        int count;
        need_start[p][y] = need_x[p].size();
        if ($fscanf(fd, "%d", count) != 1) begin
          fail({"short footprint file ", path});
          break;
        end
        for (int e = 0; e < count; e++) begin
          int x;
          int tile;
          void'($fscanf(fd, "%d %d", x, tile));
          need_x[p].push_back(x);
          need_tile[p].push_back(tile);
        end
      end
      need_start[p][need_lines] = need_x[p].size();
      $fclose(fd);
      boxes[p] = new[need_lines * probes];
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic wait_clocks(longint count);
    repeat (count) @(negedge clk);
  endtask

  task automatic end_of_frame(bit aborted);
    longint walked;
    longint shrunk_sum;
    longint grown_sum;
    if (quads_accepted > 1) begin
      demand_rate = real'(4 * quads_accepted) / real'(last_quad_time - first_quad_time + 1);
      if (demand_rate > demand_rate_max) demand_rate_max = demand_rate;
    end

    // Lookups plus duplicates lie between the shrunk and grown box totals
    if (steady != 0 && !aborted && lead != 0) begin
      walked = (demand_pos + lead_pix + 7) / 8;
      if (walked > longint'(vact) * probes) walked = longint'(vact) * probes;
      shrunk_sum = 0;
      grown_sum  = 0;
      for (int index = 0; index < int'(walked); index++) begin
        box_t box;
        box = get_box(pose_for_line(index / probes), index % probes, index / probes);
        if (box.none) continue;
        grown_sum += box_tiles(box.gx0, box.gx1, box.gy0, box.gy1, box.gempty);
        if (box.required) shrunk_sum += box_tiles(box.sx0, box.sx1, box.sy0, box.sy1, box.sempty);
      end
      $display("  frame %0d: %0d lookups + %0d duplicates against box tiles %0d to %0d",
               frame_index, lookups_frame, dups_frame, shrunk_sum, grown_sum);
      if (lookups_frame + dups_frame < shrunk_sum || lookups_frame + dups_frame > grown_sum) begin
        fail($sformatf(
             "lookups plus duplicates %0d outside %0d to %0d",
             lookups_frame + dups_frame,
             shrunk_sum,
             grown_sum
             ));
      end
    end
    if (drop_pct > 0) begin
      $display("  frame %0d: %0d of %0d prefetch lookups reported dropped", frame_index,
               drops_frame, lookups_frame);
    end
    if (drop_pct == 0 && retries_offered != 0) begin
      fail($sformatf("%0d retries offered without a dropped lookup", retries_offered));
    end
    if (lead == 0 && lookups_frame + dups_frame + headers_frame != 0) begin
      fail("requests or duplicates counted with LEAD 0");
    end
  endtask

  task automatic set_lead(int value);
    lead = value;
    lead_pix = longint'(lead) * width;
    cfg.pf_lead = PF_LEAD_W'(lead);
  endtask

  task automatic run_case();
    longint budget;
    longint start;
    bit     flushed;
    string  leads;
    real    demand_bound;

    case_errors = 0;
    messages = 0;
    committed_id = 0;
    prev_committed_id = 0;
    lookups = 0;
    headers = 0;
    outside = 0;
    behind_in_stall = 0;
    behind_outside = 0;
    cover_checked = 0;
    cover_missed = 0;
    cover_excluded = 0;
    probe_checked = 0;
    probe_missed = 0;
    margin_min = 64'sh7fff_ffff_ffff;
    margin_short = 0;
    walk_rate = 0.0;
    walk_rate_min = 1.0e9;
    demand_rate = 0.0;
    demand_rate_max = 0.0;
    rate_measured = 1'b0;
    prev_hits = -1;
    hdr_stall_max = 0;
    jumps_done = 0;
    retries_offered = 0;
    retries_taken = 0;
    retries_lost = 0;
    retries_reached = 0;
    retries_late = 0;
    retries_cleared = 0;
    stale_reports = 0;
    retries_twice = 0;
    entries_again = 0;
    retry_delay_max = 0;
    cover_left = 0;
    probe_left = 0;
    prev_retry_hits = 0;
    prev_lost = 0;
    retire_prev = 0;
    retire_count = 0;
    cleared_cause = '{0, 0, 0};
    model_clear(0);
    void'($urandom(case_seed + 7919 * run_seed));

    // Configuration
    cfg = '0;
    cfg.src_w = SRC_DIM_W'(src_w);
    cfg.src_h = SRC_DIM_W'(src_h);
    cfg.border_mode = border_mode[0];
    cfg.mesh_en = mesh_en[0];
    cfg.cell_w = CELL_W'(cell_w);
    cfg.cell_h = CELL_W'(cell_h);
    cfg.pf_lead = PF_LEAD_W'(lead);
    disp = '0;
    disp.hact = OUT_QX_W'(hact);
    disp.htot = HTOT_W'(hact + 3);
    disp.vact = OUT_Y_W'(vact);
    disp.vtot = VTOT_W'(vact + blank_lines);
    disp.latch_lead = LEAD_W'(2 * (hact + 3));

    // Reset in the middle of whatever the previous scenario left running
    @(negedge clk);
    rst_n = 1'b0;
    in_frame = 1'b0;
    wait_clocks(10);
    rst_n = 1'b1;
    wait_clocks(4);
    cmd_commit = frame_pose[0];
    wait_clocks(4);
    flushed = 1'b0;

    for (int f = 0; f < frame_lines.size(); f++) begin
      bit aborted;
      frame_index = f;
      frame_lines_cur = frame_lines[f];
      set_lead(frame_lead[f]);
      if (!flushed) begin
        if (f > 0 && frame_pose[f] != committed_id) begin
          cmd_commit = frame_pose[f];
          wait_clocks(4);
        end
        cmd_flush = 1'b1;
      end
      flushed = 1'b0;
      wait_clocks(2);

      budget = longint'(blank_lines + 4 * frame_lines_cur + 64) * line_clocks;
      start  = cycle;
      while (!demand_done && cycle - start < budget) @(negedge clk);
      aborted = frame_if.abort || reset_pending;
      if (!demand_done) fail("demand did not finish the frame");
      if (reset_pending) begin
        reset_pending = 1'b0;
        in_frame = 1'b0;
        end_of_frame(1'b1);

        // Reset in mid-frame, with the next flush in the first clock after it
        rst_n = 1'b0;
        wait_clocks(10);
        if (f + 1 < frame_lines.size()) begin
          if (frame_pose[f+1] != committed_id) cmd_commit = frame_pose[f+1];
          wait_clocks(2);
          set_lead(frame_lead[f+1]);
          cmd_flush = 1'b1;
          flushed   = 1'b1;
          wait_clocks(1);
        end
        rst_n = 1'b1;
        continue;
      end
      wait_clocks(aborted ? longint'(abort_events[0].value) : 1000 + lead_pix / 4);
      in_frame = 1'b0;
      end_of_frame(aborted);
      if (rate_measured && walk_rate < walk_rate_min) walk_rate_min = walk_rate;
    end

    // Rate and lead figures
    // The sampler takes pixels at the display rate, so a faster demand burst
    // does not raise the rate the walk must reach
    if (steady != 0 && lead >= 3) begin
      demand_bound = (demand_rate_max < DisplayRate) ? demand_rate_max : DisplayRate;
      if (!rate_measured) fail("walk rate not measured");
      else if (walk_rate_min < 2.0 * demand_bound) begin
        fail(
            $sformatf(
            "walk %.2f pixels per clock is below twice the demand %.2f", walk_rate_min, demand_bound
            ));
      end
    end
    if (steady != 0 && lead != 0 && margin_short != 0) begin
      fail($sformatf(
           "%0d footprint tiles requested less than %0d pixels ahead, least %0d",
           margin_short,
           lead_pix - LeadSlack,
           margin_min
           ));
    end
    if (jumps_done != jump_events.size()) begin
      fail($sformatf("%0d of %0d jumps completed", jumps_done, jump_events.size()));
    end
    if (hdr_stall_max > HdrPerStall) begin
      fail($sformatf("%0d header prefetches while the directory held ready low", hdr_stall_max));
    end

    // A retry leaves the buffer as soon as it is due and the port is free,
    // long before demand reaches its probe
    if (retry_bound > 0 && retry_delay_max > retry_bound) begin
      fail($sformatf(
           "a retry waited %0d clocks after it was due, bound %0d", retry_delay_max, retry_bound));
    end
    if (retry_bound > 0 && retries_late != 0) begin
      fail($sformatf("%0d due retries were discarded when demand reached their probe", retries_late
           ));
    end
    if (drop_pct > 0 && retries_taken == 0) fail("no retry was taken");
    if (drop_repeat != 0 && entries_again == 0) begin
      fail("no tile entered the buffer again after its entry had left unoffered");
    end
    if (cleared_by != 0 && cleared_cause[cleared_by] == 0) begin
      fail($sformatf("no retry was pending at the event of cause %0d", cleared_by));
    end
    if (commit_events.size() != 0 && drop_pct > 0 && stale_reports == 0) begin
      fail("no drop report arrived after the restart that it preceded");
    end

    leads = "";
    foreach (frame_lead[f]) leads = {leads, (f == 0) ? "" : "/", $sformatf("%0d", frame_lead[f])};
    $display("%-13s %-6s %-9d %-6d %-8d %-7d %-6d %-7d %-6d %-7d %-7d %-7d %-6s %-6.2f %-6d",
             case_name, leads, cover_checked, cover_missed, cover_excluded, probe_checked,
             probe_missed, outside, behind_in_stall + behind_outside, lookups, headers,
             (margin_min == 64'sh7fff_ffff_ffff) ? -1 : margin_min, rate_measured ? $sformatf
             ("%.2f", walk_rate_min) : "n/a", demand_rate_max, case_errors);
    if (drop_pct > 0) begin
      $display("  %0d drops, %0d retries offered, %0d taken, %0d dropped again", drops,
               retries_offered, retries_taken, retries_twice);
      $display("  %0d discarded at demand (%0d after they were due), %0d lost", retries_reached,
               retries_late, retries_lost);
      if (drop_repeat != 0) begin
        $display("  %0d entries of tiles whose earlier entry left unoffered", entries_again);
      end
      $display("  %0d cleared (%0d at a frame end, %0d at an abort, %0d at a restart or skip)",
               retries_cleared, cleared_cause[1], cleared_cause[2], cleared_cause[3]);
      $display("  %0d reports ignored after a restart or skip", stale_reports);
      $display("  %0d tiles left to demand, longest wait %0d clocks", cover_left + probe_left,
               retry_delay_max);
    end
  endtask

  // Name among a comma-separated list
  function automatic bit listed(string list, string name);
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (list.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    string names [$];
    string only;
    string skip;
    string line;
    int    fd;
    int    status;
    int    scenarios_run;

    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    frame_if.flush = 1'b0;
    frame_if.run = 1'b0;
    frame_if.abort = 1'b0;
    frame_if.frame = '0;
    slices_latched = '0;
    slice_latch = 1'b0;
    latch_slice = '0;
    pose = '0;
    pose_committed = '0;
    pose_commit = 1'b0;
    mesh_release = '0;
    mesh_if.rows_ready = '0;
    demand_if.valid = 1'b0;
    demand_if.ready = 1'b0;
    demand_if.data = '0;
    pref_if.tile_ready = '0;
    pref_if.tile_drop = '0;
    pref_if.drop_seq = '0;
    pref_if.hdr_ready = 1'b0;
    retire_if.retired = '0;
    cmd_flush = 1'b0;
    cmd_commit = -1;
    commit_req = -1;
    latch_req = 1'b0;
    abort_req = 1'b0;
    reset_pending = 1'b0;
    since_reset = 1'b0;
    stall_req = 0;
    stall_left = 0;
    cap_left = 0;
    committed_id = 0;
    prev_committed_id = 0;
    last_commit_time = -1000;
    in_frame = 1'b0;
    demand_on = 1'b0;
    demand_done = 1'b0;
    prev_abort = 1'b0;
    prev_rst_n = 1'b1;
    prev_hdr_valid = 1'b0;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      prev_valid[h]   = 1'b0;
      accept_count[h] = 0;
    end
    case_name = "setup";
    scenarios_run = 0;

    // Footprints from the reference model
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "build/unit/scan_ahead/cases";
    if (!$value$plusargs("only=%s", only)) only = "";
    if (!$value$plusargs("skip=%s", skip)) skip = "";
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
    if (!$test$plusargs("nogen")) begin
      status = $system(
          {
            "${PYTHON:-/usr/bin/python3} dv/unit/scan_ahead/scan_cases.py --out ",
            cases_dir,
            (only != "") ? {" --only ", only} : "",
            (skip != "") ? {" --skip ", skip} : ""
          }
      );
      if (status != 0) fail($sformatf("scenario generator exited with %0d", status));
    end
    fd = $fopen({cases_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      fail("no scenario list");
    end else begin
      while ($fgets(
          line, fd
      ) > 0) begin
        string name;
        if ($sscanf(line, "%s", name) == 1) names.push_back(name);
      end
      $fclose(fd);
    end

    $display("%-13s %-6s %-9s %-6s %-8s %-7s %-6s %-7s %-6s %-7s %-7s %-7s %-6s %-6s %-6s",
             "scenario", "lead", "footprint", "missed", "excluded", "probes", "missed", "outside",
             "behind", "lookups", "headers", "margin", "walk", "demand", "errors");
    foreach (names[n]) begin
      if ((only != "" && !listed(only, names[n])) || listed(skip, names[n])) continue;
      load_case(names[n]);
      if (case_errors == 0) run_case();
      scenarios_run++;
    end
    if (scenarios_run == 0) fail("no scenarios ran");

    if (errors == 0) $display("PASS tb_scan_ahead: %0d scenarios", scenarios_run);
    else $display("FAIL tb_scan_ahead: %0d errors", errors);
    $finish;
  end

endmodule
