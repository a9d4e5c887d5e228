// ============================================================================
// pa_scan_ahead_flat.sv : flat-port wrapper of the scan-ahead prefetcher
// ============================================================================

module pa_scan_ahead_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control, configuration and poses
    // ========================================================================
    input logic                        frame_flush,
    input logic                        frame_run,
    input logic                        frame_abort,
    input logic      [FRAME_NUM_W-1:0] frame_num,
    input logic      [    SLICE_W-1:0] slices_latched,
    input eye_cfg_t                    cfg,
    input disp_cfg_t                   timing_cfg,
    input logic                        slice_latch,
    input logic      [    SLICE_W-1:0] latch_slice,
    input pose_t     [            1:0] pose,
    input pose_t                       pose_committed,
    input logic                        pose_commit,

    // ========================================================================
    // Mesh buffer reads
    // ========================================================================
    output logic                        mesh_rd_en,
    output logic       [MESH_IDX_W-1:0] mesh_rd_row,
    output logic       [MESH_IDX_W-1:0] mesh_rd_col,
    input  mesh_vert_t                  mesh_rd_top,
    input  mesh_vert_t                  mesh_rd_bottom,
    input  logic       [MESH_IDX_W-1:0] mesh_rows_ready,
    input  logic       [MESH_IDX_W-1:0] mesh_release,

    // ========================================================================
    // Demand quads and retire count, observed
    // ========================================================================
    input logic                         demand_valid,
    input logic                         demand_ready,
    input quad_coord_t                  demand_data,
    input logic        [QUAD_SEQ_W-1:0] retired,
    input logic        [  TICKET_W-1:0] issued,

    // ========================================================================
    // Tile and header prefetch
    // ========================================================================
    output logic [CACHE_HALVES-1:0]                 pref_tile_valid,
    input  logic [CACHE_HALVES-1:0]                 pref_tile_ready,
    output logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] pref_tile_tx,
    output logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] pref_tile_ty,
    input  logic [CACHE_HALVES-1:0]                 pref_tile_drop,
    input  logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] pref_drop_tx,
    input  logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] pref_drop_ty,
    input  logic [CACHE_HALVES-1:0][QUAD_SEQ_W-1:0] pref_drop_seq,
    output logic                                    pref_hdr_valid,
    input  logic                                    pref_hdr_ready,
    output logic [    TILE_X_W-1:0]                 pref_hdr_tx,
    output logic [    TILE_Y_W-1:0]                 pref_hdr_ty,

    // ========================================================================
    // Counters
    // ========================================================================
    output logic [CNT_INC_W-1:0] cnt_pf_lookup,
    output logic [CNT_INC_W-1:0] cnt_pf_duplicate,
    output logic [CNT_INC_W-1:0] cnt_pf_retry,
    output logic [CNT_INC_W-1:0] cnt_pf_retry_lost
);

  pa_frame_if frame ();
  pa_mesh_if mesh ();
  pa_quad_if demand ();
  pa_retire_if retire ();
  pa_pref_if pref ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush         = frame_flush;
  assign frame.run           = frame_run;
  assign frame.abort         = frame_abort;
  assign frame.frame         = frame_num;

  assign mesh_rd_en          = mesh.scan_rd_en;
  assign mesh_rd_row         = mesh.scan_rd_row;
  assign mesh_rd_col         = mesh.scan_rd_col;
  assign mesh.scan_rd_top    = mesh_rd_top;
  assign mesh.scan_rd_bottom = mesh_rd_bottom;
  assign mesh.rows_ready     = mesh_rows_ready;

  assign demand.valid        = demand_valid;
  assign demand.ready        = demand_ready;
  assign demand.data         = demand_data;

  assign retire.retired      = retired;
  assign retire.issued       = issued;

  assign pref_tile_valid     = pref.tile_valid;
  assign pref_tile_tx        = pref.tile_tx;
  assign pref_tile_ty        = pref.tile_ty;
  assign pref.tile_ready     = pref_tile_ready;
  assign pref.tile_drop      = pref_tile_drop;
  assign pref.drop_tx        = pref_drop_tx;
  assign pref.drop_ty        = pref_drop_ty;
  assign pref.drop_seq       = pref_drop_seq;
  assign pref_hdr_valid      = pref.hdr_valid;
  assign pref_hdr_tx         = pref.hdr_tx;
  assign pref_hdr_ty         = pref.hdr_ty;
  assign pref.hdr_ready      = pref_hdr_ready;

  // ==========================================================================
  // Scan-ahead generator
  // ==========================================================================
  pa_scan_ahead u_scan_ahead (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .frame            (frame),
      .slices_latched   (slices_latched),
      .cfg              (cfg),
      .disp             (timing_cfg),
      .slice_latch      (slice_latch),
      .latch_slice      (latch_slice),
      .pose             (pose),
      .pose_committed   (pose_committed),
      .pose_commit      (pose_commit),
      .mesh             (mesh),
      .mesh_release     (mesh_release),
      .demand           (demand),
      .retire           (retire),
      .pref             (pref),
      .cnt_pf_lookup    (cnt_pf_lookup),
      .cnt_pf_duplicate (cnt_pf_duplicate),
      .cnt_pf_retry     (cnt_pf_retry),
      .cnt_pf_retry_lost(cnt_pf_retry_lost)
  );

endmodule
