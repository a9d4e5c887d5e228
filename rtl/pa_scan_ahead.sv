// ============================================================================
// pa_scan_ahead.sv : scan-ahead tile and header prefetch
// ============================================================================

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

  logic                         live;
  logic                         clear;
  logic                         mesh_on;
  logic        [ SRC_DIM_W-1:0] src_w;
  logic        [ SRC_DIM_W-1:0] src_h;
  logic                         border_mode;
  logic        [   OUT_Y_W-1:0] reach_line;
  logic        [   OUT_X_W-1:0] reach_x;
  logic        [QUAD_SEQ_W-1:0] retired;
  logic                         jump;
  logic                         issue;
  logic                         issue_probe;
  logic                         prime;
  logic                         slot_read;
  logic                         run_pending;
  logic                         span2;
  logic                         released;
  logic                         prev_ok;
  logic        [   OUT_Y_W-1:0] walk_y;
  logic        [   PROBE_W-1:0] walk_k;
  logic        [   OUT_X_W-1:0] walk_x;
  homography_t                  walk_hom;
  logic                         credit_ok;

  // Lead read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic        [ PF_LEAD_W-1:0] lead;
  // verilator lint_on UNUSEDSIGNAL

  assign live  = frame.run && !frame.abort;
  assign clear = frame.flush || frame.abort;

  // ==========================================================================
  // Walk
  // ==========================================================================
  pa_scan_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (frame.flush),
      .abort         (frame.abort),
      .live          (live),
      .slices_latched(slices_latched),
      .cfg           (cfg),
      .disp          (disp),
      .slice_latch   (slice_latch),
      .latch_slice   (latch_slice),
      .pose          (pose),
      .pose_committed(pose_committed),
      .pose_commit   (pose_commit),
      .rows_ready    (mesh.rows_ready),
      .mesh_release  (mesh_release),
      .quad_fire     (demand.valid && demand.ready),
      .quad_line     (demand.data.line),
      .quad_qx       (demand.data.qx),
      .retire_count  (retire.retired),
      .credit_ok     (credit_ok),
      .lead          (lead),
      .mesh_on       (mesh_on),
      .src_w         (src_w),
      .src_h         (src_h),
      .border_mode   (border_mode),
      .reach_line    (reach_line),
      .reach_x       (reach_x),
      .retired       (retired),
      .jump          (jump),
      .issue         (issue),
      .issue_probe   (issue_probe),
      .prime         (prime),
      .slot_read     (slot_read),
      .run_pending   (run_pending),
      .span2         (span2),
      .released      (released),
      .prev_ok       (prev_ok),
      .walk_y        (walk_y),
      .walk_k        (walk_k),
      .probe_x       (walk_x),
      .walk_hom      (walk_hom),
      .mesh_rd_en    (mesh.scan_rd_en),
      .mesh_rd_row   (mesh.scan_rd_row),
      .mesh_rd_col   (mesh.scan_rd_col)
  );

  // ==========================================================================
  // Box pipeline
  // ==========================================================================
  logic                box_done;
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
      .clear         (clear),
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
      .in_x          (walk_x),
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
  logic                fifo_valid;
  logic                fifo_ready;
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

  pa_scan_fifo u_probe_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .issue_probe   (issue_probe),
      .credit_ok     (credit_ok),
      .box_done      (box_done),
      .box_empty     (box_empty),
      .box_prev_valid(box_prev_valid),
      .box_tx0       (box_tx0),
      .box_tx1       (box_tx1),
      .box_ty0       (box_ty0),
      .box_ty1       (box_ty1),
      .box_ptx0      (box_ptx0),
      .box_ptx1      (box_ptx1),
      .box_pty0      (box_pty0),
      .box_pty1      (box_pty1),
      .box_y         (box_y),
      .box_k         (box_k),
      .out_valid     (fifo_valid),
      .out_ready     (fifo_ready),
      .out_prev_valid(in_prev_valid),
      .out_tx0       (in_tx0),
      .out_tx1       (in_tx1),
      .out_ty0       (in_ty0),
      .out_ty1       (in_ty1),
      .out_ptx0      (in_ptx0),
      .out_ptx1      (in_ptx1),
      .out_pty0      (in_pty0),
      .out_pty1      (in_pty1),
      .out_y         (in_y),
      .out_k         (in_k)
  );

  // ==========================================================================
  // Filters and requests
  // ==========================================================================
  pa_scan_issue u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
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
