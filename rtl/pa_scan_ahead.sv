// ============================================================================
// pa_scan_ahead.sv : scan-ahead tile and header prefetch
// ============================================================================

// The walk uses only the raster size of disp, the mesh, source, border and
// prefetch fields of cfg, the homographies of the poses, the position of
// the demand quads and the retire count.
// verilator lint_off UNUSEDSIGNAL
module pa_scan_ahead
  import pa_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           pa_frame_if.unit                  frame,
    input  logic            [   SLICE_W-1:0] slices_latched,
    input  eye_cfg_t                         cfg,
    input  disp_cfg_t                        disp,
    input  logic                             slice_latch,
    input  logic            [   SLICE_W-1:0] latch_slice,
    input  pose_t           [           1:0] pose,
    input  pose_t                            pose_committed,
    input  logic                             pose_commit,
           pa_mesh_if.scan                   mesh,
    input  logic            [MESH_IDX_W-1:0] mesh_release,
           pa_quad_if.mon                    demand,
           pa_retire_if.mon                  retire,
           pa_pref_if.gen                    pref,
    output logic            [ CNT_INC_W-1:0] cnt_pf_lookup,
    output logic            [ CNT_INC_W-1:0] cnt_pf_duplicate,
    output logic            [ CNT_INC_W-1:0] cnt_pf_retry,
    output logic            [ CNT_INC_W-1:0] cnt_pf_retry_lost
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned ProbeCountW = PROBE_W + 1;
  localparam int unsigned PosXW = OUT_X_W + 1;
  localparam int unsigned LineW = OUT_Y_W + 1;
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned AlignSteps = MESH_IDX_W;
  localparam int unsigned AlignW = $clog2(AlignSteps + 1);
  localparam int unsigned DivW = OUT_Y_W + 1;
  localparam int unsigned ProbeShift = 3;

  localparam logic [MESH_IDX_W-1:0] LastVertex = MESH_IDX_W'(MESH_CELLS);

  // ==========================================================================
  // Frame setup
  // ==========================================================================
  logic                   walking;
  logic [  PF_LEAD_W-1:0] lead;
  logic                   mesh_on;
  logic [     CELL_W-1:0] cell_w;
  logic [     CELL_W-1:0] cell_h;
  logic [  SRC_DIM_W-1:0] src_w;
  logic [  SRC_DIM_W-1:0] src_h;
  logic                   border_mode;
  logic [ProbeCountW-1:0] probes;
  logic [    PROBE_W-1:0] last_k;
  logic [      PosXW-1:0] line_pixels;
  logic                   live;

  assign probes      = ProbeCountW'(({1'b0, disp.hact} + 1'b1) >> 1);
  assign last_k      = PROBE_W'(probes - 1'b1);
  assign line_pixels = {1'b0, disp.hact, 2'b00};
  assign live        = frame.run && !frame.abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking     <= 1'b0;
      lead        <= '0;
      mesh_on     <= 1'b0;
      cell_w      <= '0;
      cell_h      <= '0;
      src_w       <= '0;
      src_h       <= '0;
      border_mode <= 1'b0;
    end else if (frame.flush) begin
      walking     <= cfg.pf_lead != '0;
      lead        <= cfg.pf_lead;
      mesh_on     <= cfg.mesh_en;
      cell_w      <= cfg.cell_w;
      cell_h      <= cfg.cell_h;
      src_w       <= cfg.src_w;
      src_h       <= cfg.src_h;
      border_mode <= cfg.border_mode;
    end else if (frame.abort) begin
      walking <= 1'b0;
    end
  end

  // ==========================================================================
  // Demand position
  // ==========================================================================
  logic [OUT_Y_W-1:0] demand_line;
  logic [  PosXW-1:0] demand_x;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      demand_line <= '0;
      demand_x    <= '0;
    end else if (demand.valid && demand.ready) begin
      demand_line <= demand.data.line;
      demand_x    <= {1'b0, demand.data.qx, 2'b00} + PosXW'(QUAD_PIX);
    end
  end

  // The same position with the end of a line taken as the start of the next,
  // for the retry buffer
  logic [OUT_Y_W-1:0] reach_line;
  logic [OUT_X_W-1:0] reach_x;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      reach_line <= '0;
      reach_x    <= '0;
    end else if (demand.valid && demand.ready) begin
      if ({1'b0, demand.data.qx, 2'b00} + PosXW'(QUAD_PIX) >= line_pixels) begin
        reach_line <= demand.data.line + 1'b1;
        reach_x    <= '0;
      end else begin
        reach_line <= demand.data.line;
        reach_x    <= {demand.data.qx, 2'b00} + OUT_X_W'(QUAD_PIX);
      end
    end
  end

  // Retire count of the clock before
  logic [QUAD_SEQ_W-1:0] retired;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      retired <= '0;
    end else begin
      retired <= retire.retired;
    end
  end

  // ==========================================================================
  // Walk position
  // ==========================================================================
  logic [OUT_Y_W-1:0] walk_y;
  logic [PROBE_W-1:0] walk_k;
  logic [  PosXW-1:0] walk_x;
  logic [  LineW-1:0] lead_line;
  logic               lead_ok;
  logic               passed;
  logic               in_frame_lines;

  assign walk_x = PosXW'({walk_k, {ProbeShift{1'b0}}});
  assign lead_line = LineW'(demand_line) + LineW'(lead);
  assign lead_ok        = (LineW'(walk_y) < lead_line)
      || ((LineW'(walk_y) == lead_line) && (walk_x < demand_x));
  assign passed = (demand_line > walk_y) || ((demand_line == walk_y) && (demand_x > walk_x));
  assign in_frame_lines = walk_y < disp.vact;

  // Slices latched, counting a latch taken in this clock
  logic [SLICE_W:0] latched;
  logic [  LineW:0] restart_line;

  always_comb begin
    latched = {1'b0, slices_latched};
    if (slice_latch && ({1'b0, latch_slice} + 1'b1 > latched)) begin
      latched = {1'b0, latch_slice} + 1'b1;
    end
  end

  assign restart_line = (LineW + 1)'(latched) << $clog2(SLICE_LINES);

  // Moves of the walk: a pose commit first, then the demand passing it
  logic               restart;
  logic               skip;
  logic               jump;
  logic [OUT_Y_W-1:0] jump_y;
  logic [PROBE_W-1:0] jump_k;
  logic [  PosXW-1:0] skip_k_full;

  assign restart     = walking && live && pose_commit && ((LineW + 1)'(walk_y) >= restart_line);
  assign skip        = walking && live && passed;
  assign jump        = restart || skip;
  assign skip_k_full = (demand_x + PosXW'(7)) >> ProbeShift;

  always_comb begin
    if (restart) begin
      jump_y = OUT_Y_W'(restart_line);
      jump_k = '0;
    end else if ((demand_x >= line_pixels) || (skip_k_full > PosXW'(last_k))) begin
      jump_y = demand_line + 1'b1;
      jump_k = '0;
    end else begin
      jump_y = demand_line;
      jump_k = PROBE_W'(skip_k_full);
    end
  end

  // ==========================================================================
  // Mesh cell of the walk
  // ==========================================================================
  // After a move the cell row and column are found by a short restoring
  // division, one quotient bit a clock, while the walk waits.
  logic [MESH_IDX_W-1:0] cell_row;
  logic [    CELL_W-1:0] cell_v;
  logic [MESH_IDX_W-1:0] cell_col;
  logic [    CELL_W-1:0] cell_u;
  logic [MESH_IDX_W-1:0] prime_col;
  logic [    AlignW-1:0] align_left;
  logic [      DivW-1:0] rem_y;
  logic [      DivW-1:0] rem_x;
  logic [MESH_IDX_W-1:0] quo_y;
  logic [MESH_IDX_W-1:0] quo_x;
  logic                  aligning;

  assign aligning = align_left != '0;

  // Columns of the probe: cell_col to last_col, one more when the probe
  // reaches into the next cell
  logic                  span_next;
  logic [MESH_IDX_W-1:0] last_col;
  logic                  span2;
  logic                  released;
  logic                  rows_ok;
  logic                  need_read;
  logic                  prime;
  logic                  slot_read;

  assign span_next = ({1'b0, cell_u} + (CELL_W + 1)'(TILE_DIM - 1)) >= {1'b0, cell_w};
  always_comb begin
    last_col = cell_col + MESH_IDX_W'(1) + MESH_IDX_W'(span_next);
    if (last_col > LastVertex) begin
      last_col = LastVertex;
    end
  end
  assign span2     = last_col == cell_col + MESH_IDX_W'(2);
  assign released  = mesh_on && (cell_row < mesh_release);
  assign rows_ok   = !mesh_on || released || (cell_row < mesh.rows_ready);
  assign need_read = mesh_on && !released;
  assign prime     = need_read && (prime_col < last_col);
  assign slot_read = need_read && (prime_col <= last_col);

  // ==========================================================================
  // Issue
  // ==========================================================================
  logic [FifoCountW-1:0] fifo_count;
  logic [FifoCountW-1:0] inflight;
  logic                  credit_ok;
  logic                  issue;
  logic                  issue_probe;
  logic                  run_pending;
  logic [   OUT_Y_W-1:0] run_y;
  logic [   PROBE_W-1:0] run_k;
  logic                  prev_ok;
  logic                  box_done;
  logic                  line_end;

  assign credit_ok = (32'(inflight) + 32'(fifo_count)) < FifoDepth;
  assign issue       = walking && live && !jump && !aligning && in_frame_lines && lead_ok
      && credit_ok && rows_ok;
  assign issue_probe = issue && !prime;
  assign line_end = walk_k == last_k;
  assign prev_ok = (walk_y > run_y) && ((walk_y - 1'b1 > run_y) || (walk_k >= run_k));

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      walk_y      <= '0;
      walk_k      <= '0;
      cell_row    <= '0;
      cell_v      <= '0;
      cell_col    <= '0;
      cell_u      <= '0;
      prime_col   <= '0;
      run_pending <= 1'b1;
      run_y       <= '0;
      run_k       <= '0;
      align_left  <= '0;
      rem_y       <= '0;
      rem_x       <= '0;
      quo_y       <= '0;
      quo_x       <= '0;
    end else if (jump) begin
      walk_y      <= jump_y;
      walk_k      <= jump_k;
      run_pending <= 1'b1;
      run_y       <= jump_y;
      run_k       <= jump_k;
      align_left  <= mesh_on ? AlignW'(AlignSteps) : '0;
      rem_y       <= DivW'(jump_y);
      rem_x       <= DivW'({jump_k, {ProbeShift{1'b0}}});
      quo_y       <= '0;
      quo_x       <= '0;
    end else if (aligning) begin
      logic [DivW-1:0] step_y;
      logic [DivW-1:0] step_x;
      step_y = DivW'(cell_h) << (align_left - 1'b1);
      step_x = DivW'(cell_w) << (align_left - 1'b1);
      if (rem_y >= step_y) begin
        rem_y                  <= rem_y - step_y;
        quo_y[align_left-1'b1] <= 1'b1;
      end
      if (rem_x >= step_x) begin
        rem_x                  <= rem_x - step_x;
        quo_x[align_left-1'b1] <= 1'b1;
      end
      align_left <= align_left - 1'b1;
      if (align_left == AlignW'(1)) begin
        cell_row  <= (rem_y >= step_y) ? (quo_y | MESH_IDX_W'(1)) : quo_y;
        cell_v    <= CELL_W'((rem_y >= step_y) ? rem_y - step_y : rem_y);
        cell_col  <= (rem_x >= step_x) ? (quo_x | MESH_IDX_W'(1)) : quo_x;
        cell_u    <= CELL_W'((rem_x >= step_x) ? rem_x - step_x : rem_x);
        prime_col <= (rem_x >= step_x) ? (quo_x | MESH_IDX_W'(1)) : quo_x;
      end
    end else if (issue) begin
      if (slot_read) begin
        run_pending <= 1'b0;
      end
      if (prime) begin
        prime_col <= prime_col + 1'b1;
      end else if (line_end) begin
        walk_y      <= walk_y + 1'b1;
        walk_k      <= '0;
        cell_col    <= '0;
        cell_u      <= '0;
        prime_col   <= '0;
        run_pending <= 1'b1;
        if (cell_v + 1'b1 >= cell_h) begin
          cell_v   <= '0;
          cell_row <= cell_row + 1'b1;
        end else begin
          cell_v <= cell_v + 1'b1;
        end
      end else begin
        walk_k <= walk_k + 1'b1;
        if (slot_read && prime_col == last_col) begin
          prime_col <= prime_col + 1'b1;
        end
        if ({1'b0, cell_u} + (CELL_W + 1)'(TILE_DIM) >= {1'b0, cell_w}) begin
          cell_u   <= CELL_W'({1'b0, cell_u} + (CELL_W + 1)'(TILE_DIM) - {1'b0, cell_w});
          cell_col <= cell_col + 1'b1;
        end else begin
          cell_u <= cell_u + CELL_W'(TILE_DIM);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || frame.abort) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + FifoCountW'(issue_probe) - FifoCountW'(box_done);
    end
  end

  assign mesh.scan_rd_en  = issue && slot_read;
  assign mesh.scan_rd_row = cell_row;
  assign mesh.scan_rd_col = prime ? prime_col : last_col;

  // ==========================================================================
  // Pose of the probe line
  // ==========================================================================
  logic        [SLICE_W-1:0] walk_slice;
  homography_t               walk_hom;

  assign walk_slice = SLICE_W'(walk_y >> $clog2(SLICE_LINES));
  assign walk_hom   = ({1'b0, walk_slice} < latched) ? pose[walk_slice[0]].hom : pose_committed.hom;

  // ==========================================================================
  // Box pipeline
  // ==========================================================================
  logic                box_empty;
  logic [TILE_X_W-1:0] box_tx0;
  logic [TILE_X_W-1:0] box_tx1;
  logic [TILE_Y_W-1:0] box_ty0;
  logic [TILE_Y_W-1:0] box_ty1;
  logic                box_prev_valid;
  logic [TILE_X_W-1:0] box_ptx0;
  logic [TILE_X_W-1:0] box_ptx1;
  logic [TILE_Y_W-1:0] box_pty0;
  logic [TILE_Y_W-1:0] box_pty1;
  logic [ OUT_Y_W-1:0] box_y;
  logic [ PROBE_W-1:0] box_k;

  pa_scan_box u_box (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (frame.flush || frame.abort),
      .mesh_on       (mesh_on),
      .src_w         (src_w),
      .src_h         (src_h),
      .border_mode   (border_mode),
      .in_valid      (issue),
      .in_probe      (!prime),
      .in_read       (slot_read),
      .in_run_start  (run_pending),
      .in_span2      (span2),
      .in_skip       (released),
      .in_prev_ok    (prev_ok),
      .in_k          (walk_k),
      .in_x          (walk_x[OUT_X_W-1:0]),
      .in_y          (walk_y),
      .in_hom        (walk_hom),
      .mesh_top      (mesh.scan_rd_top),
      .mesh_bottom   (mesh.scan_rd_bottom),
      .out_valid     (box_done),
      .out_empty     (box_empty),
      .out_tx0       (box_tx0),
      .out_tx1       (box_tx1),
      .out_ty0       (box_ty0),
      .out_ty1       (box_ty1),
      .out_prev_valid(box_prev_valid),
      .out_ptx0      (box_ptx0),
      .out_ptx1      (box_ptx1),
      .out_pty0      (box_pty0),
      .out_pty1      (box_pty1),
      .out_y         (box_y),
      .out_k         (box_k)
  );

  // ==========================================================================
  // Probe FIFO
  // ==========================================================================
  localparam int unsigned RecordW = 1 + 4 * TILE_X_W + 4 * TILE_Y_W + OUT_Y_W + PROBE_W;

  logic [RecordW-1:0] fifo_in;
  logic [RecordW-1:0] fifo_out;
  logic               fifo_valid;
  logic               fifo_ready;

  assign fifo_in = {
    box_prev_valid,
    box_tx0,
    box_tx1,
    box_ty0,
    box_ty1,
    box_ptx0,
    box_ptx1,
    box_pty0,
    box_pty1,
    box_y,
    box_k
  };

  // The walk credit keeps the FIFO from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(FifoDepth),
      .WIDTH(RecordW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (frame.flush || frame.abort),
      .in_valid (box_done && !box_empty),
      .in_ready (),
      .in_data  (fifo_in),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ==========================================================================
  // Filters and requests
  // ==========================================================================
  logic                in_prev_valid;
  logic [TILE_X_W-1:0] in_tx0;
  logic [TILE_X_W-1:0] in_tx1;
  logic [TILE_Y_W-1:0] in_ty0;
  logic [TILE_Y_W-1:0] in_ty1;
  logic [TILE_X_W-1:0] in_ptx0;
  logic [TILE_X_W-1:0] in_ptx1;
  logic [TILE_Y_W-1:0] in_pty0;
  logic [TILE_Y_W-1:0] in_pty1;
  logic [ OUT_Y_W-1:0] in_y;
  logic [ PROBE_W-1:0] in_k;

  assign {
    in_prev_valid, in_tx0, in_tx1, in_ty0, in_ty1, in_ptx0, in_ptx1, in_pty0, in_pty1, in_y, in_k
  } = fifo_out;

  pa_scan_issue u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (frame.flush || frame.abort),
      .live             (live),
      .walk_moved       (jump),
      .in_valid         (fifo_valid),
      .in_ready         (fifo_ready),
      .in_tx0           (in_tx0),
      .in_tx1           (in_tx1),
      .in_ty0           (in_ty0),
      .in_ty1           (in_ty1),
      .in_prev_valid    (in_prev_valid),
      .in_ptx0          (in_ptx0),
      .in_ptx1          (in_ptx1),
      .in_pty0          (in_pty0),
      .in_pty1          (in_pty1),
      .in_y             (in_y),
      .in_k             (in_k),
      .reach_line       (reach_line),
      .reach_x          (reach_x),
      .retired          (retired),
      .pref             (pref),
      .cnt_pf_lookup    (cnt_pf_lookup),
      .cnt_pf_duplicate (cnt_pf_duplicate),
      .cnt_pf_retry     (cnt_pf_retry),
      .cnt_pf_retry_lost(cnt_pf_retry_lost)
  );

endmodule
