// ============================================================================
// pa_scan_walk.sv : probe walk ahead of the demand position
// ============================================================================

module pa_scan_walk
  import pa_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         abort,
    input  logic                         live,
    input  logic        [   SLICE_W-1:0] slices_latched,
    // Only the mesh, source, border and prefetch fields of cfg and the active
    // size of disp are read
    // verilator lint_off UNUSEDSIGNAL
    input  eye_cfg_t                     cfg,
    input  disp_cfg_t                    disp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         slice_latch,
    input  logic        [   SLICE_W-1:0] latch_slice,
    input  pose_t       [           1:0] pose,
    // Only the homography of the committed pose is read
    // verilator lint_off UNUSEDSIGNAL
    input  pose_t                        pose_committed,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         pose_commit,
    input  logic        [MESH_IDX_W-1:0] rows_ready,
    input  logic        [MESH_IDX_W-1:0] mesh_release,
    input  logic                         quad_fire,
    input  logic        [   OUT_Y_W-1:0] quad_line,
    input  logic        [  OUT_QX_W-1:0] quad_qx,
    input  logic        [QUAD_SEQ_W-1:0] retire_count,
    input  logic                         credit_ok,
    output logic        [ PF_LEAD_W-1:0] lead,
    output logic                         mesh_on,
    output logic        [ SRC_DIM_W-1:0] src_w,
    output logic        [ SRC_DIM_W-1:0] src_h,
    output logic                         border_mode,
    output logic        [   OUT_Y_W-1:0] reach_line,
    output logic        [   OUT_X_W-1:0] reach_x,
    output logic        [QUAD_SEQ_W-1:0] retired,
    output logic                         jump,
    output logic                         issue,
    output logic                         issue_probe,
    output logic                         prime,
    output logic                         slot_read,
    output logic                         run_pending,
    output logic                         span2,
    output logic                         released,
    output logic                         prev_ok,
    output logic        [   OUT_Y_W-1:0] walk_y,
    output logic        [   PROBE_W-1:0] walk_k,
    output logic        [   OUT_X_W-1:0] probe_x,
    output homography_t                  walk_hom,
    output logic                         mesh_rd_en,
    output logic        [MESH_IDX_W-1:0] mesh_rd_row,
    output logic        [MESH_IDX_W-1:0] mesh_rd_col
);

  localparam int unsigned ProbeCountW = PROBE_W + 1;
  localparam int unsigned PosXW = OUT_X_W + 1;
  localparam int unsigned LineW = OUT_Y_W + 1;
  localparam int unsigned AlignSteps = MESH_IDX_W;
  localparam int unsigned AlignW = $clog2(AlignSteps + 1);
  localparam int unsigned DivW = OUT_Y_W + 1;
  localparam int unsigned ProbeShift = 3;

  localparam logic [MESH_IDX_W-1:0] LastVertex = MESH_IDX_W'(MESH_CELLS);

  // ==========================================================================
  // Frame setup
  // ==========================================================================
  logic                   walking;
  logic [     CELL_W-1:0] cell_w;
  logic [     CELL_W-1:0] cell_h;
  logic [ProbeCountW-1:0] probes;
  logic [    PROBE_W-1:0] last_k;
  logic [      PosXW-1:0] line_pixels;

  assign probes      = ProbeCountW'(({1'b0, disp.hact} + 1'b1) >> 1);
  assign last_k      = PROBE_W'(probes - 1'b1);
  assign line_pixels = {1'b0, disp.hact, 2'b00};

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
    end else if (flush) begin
      walking     <= cfg.pf_lead != '0;
      lead        <= cfg.pf_lead;
      mesh_on     <= cfg.mesh_en;
      cell_w      <= cfg.cell_w;
      cell_h      <= cfg.cell_h;
      src_w       <= cfg.src_w;
      src_h       <= cfg.src_h;
      border_mode <= cfg.border_mode;
    end else if (abort) begin
      walking <= 1'b0;
    end
  end

  // ==========================================================================
  // Demand position
  // ==========================================================================
  logic [OUT_Y_W-1:0] demand_line;
  logic [  PosXW-1:0] demand_x;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      demand_line <= '0;
      demand_x    <= '0;
    end else if (quad_fire) begin
      demand_line <= quad_line;
      demand_x    <= {1'b0, quad_qx, 2'b00} + PosXW'(QUAD_PIX);
    end
  end

  // The same position with the end of a line taken as the start of the next,
  // for the retry buffer

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reach_line <= '0;
      reach_x    <= '0;
    end else if (quad_fire) begin
      if ({1'b0, quad_qx, 2'b00} + PosXW'(QUAD_PIX) >= line_pixels) begin
        reach_line <= quad_line + 1'b1;
        reach_x    <= '0;
      end else begin
        reach_line <= quad_line;
        reach_x    <= {quad_qx, 2'b00} + OUT_X_W'(QUAD_PIX);
      end
    end
  end

  // Retire count of the clock before

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      retired <= '0;
    end else begin
      retired <= retire_count;
    end
  end

  // ==========================================================================
  // Walk position
  // ==========================================================================
  logic [LineW-1:0] lead_line;
  logic [PosXW-1:0] walk_x;
  logic             lead_ok;
  logic             passed;
  logic             in_frame_lines;

  assign walk_x = PosXW'({walk_k, {ProbeShift{1'b0}}});
  assign probe_x = walk_x[OUT_X_W-1:0];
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
  logic                  rows_ok;
  logic                  need_read;

  assign span_next = ({1'b0, cell_u} + (CELL_W + 1)'(TILE_DIM - 1)) >= {1'b0, cell_w};
  always_comb begin
    last_col = cell_col + MESH_IDX_W'(1) + MESH_IDX_W'(span_next);
    if (last_col > LastVertex) begin
      last_col = LastVertex;
    end
  end
  assign span2     = last_col == cell_col + MESH_IDX_W'(2);
  assign released  = mesh_on && (cell_row < mesh_release);
  assign rows_ok   = !mesh_on || released || (cell_row < rows_ready);
  assign need_read = mesh_on && !released;
  assign prime     = need_read && (prime_col < last_col);
  assign slot_read = need_read && (prime_col <= last_col);

  // ==========================================================================
  // Issue
  // ==========================================================================
  logic [OUT_Y_W-1:0] run_y;
  logic [PROBE_W-1:0] run_k;
  logic               line_end;

  assign issue       = walking && live && !jump && !aligning && in_frame_lines && lead_ok
      && credit_ok && rows_ok;
  assign issue_probe = issue && !prime;
  assign line_end = walk_k == last_k;
  assign prev_ok = (walk_y > run_y) && ((walk_y - 1'b1 > run_y) || (walk_k >= run_k));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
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

  assign mesh_rd_en  = issue && slot_read;
  assign mesh_rd_row = cell_row;
  assign mesh_rd_col = prime ? prime_col : last_col;

  // ==========================================================================
  // Pose of the probe line
  // ==========================================================================
  logic [SLICE_W-1:0] walk_slice;

  assign walk_slice = SLICE_W'(walk_y >> $clog2(SLICE_LINES));
  assign walk_hom   = ({1'b0, walk_slice} < latched) ? pose[walk_slice[0]].hom : pose_committed.hom;

endmodule
