// ============================================================================
// pa_eye.sv : one eye pipeline from AXI to pixel stream
// ============================================================================

module pa_eye
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_disp,
    input logic rst_disp_n,

           pa_cfg_if.eye      cfg,
           pa_cnt_if.counters cnt,
           pa_dbg_if.eye      dbg,
           pa_axi_if.mgr      axi,
           pa_disp_if.sink    disp,
           pa_stream_if.src   stream,
    output logic              in_frame
);

  // ==========================================================================
  // Counter indices
  // ==========================================================================
  localparam int unsigned CntFrames = 0;
  localparam int unsigned CntAborts = 1;
  localparam int unsigned CntUnderflows = 2;
  localparam int unsigned CntUnderflowPixels = 3;
  localparam int unsigned CntTileErrors = 4;
  localparam int unsigned CntHdrErrors = 5;
  localparam int unsigned CntMeshErrors = 6;
  localparam int unsigned CntLayerErrors = 7;
  localparam int unsigned CntPoseOverruns = 8;
  localparam int unsigned CntTileReads = 9;
  localparam int unsigned CntTileBeats = 10;
  localparam int unsigned CntHdrReads = 11;
  localparam int unsigned CntMeshBeats = 12;
  localparam int unsigned CntLayerBeats = 13;
  localparam int unsigned CntLookups = 14;
  localparam int unsigned CntMisses = 15;
  localparam int unsigned CntPrefetchFills = 16;
  localparam int unsigned CntLookupStalls = 17;
  localparam int unsigned CntTicketWaits = 18;
  localparam int unsigned CntQuadsOut = 19;
  localparam int unsigned CntListed = 20;

  localparam logic [NUM_COUNTERS-1:0] CntPresent = NUM_COUNTERS'((64'(1) << CntListed) - 1);
  localparam logic [NUM_COUNTERS-1:0] CntQuadStep = NUM_COUNTERS'(64'(1) << CntUnderflowPixels);

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================
  pa_frame_if eye_frame ();
  pa_fill_req_if fill_req ();
  pa_fill_done_if fill_done ();
  pa_pref_if pref ();
  pa_rd_if mesh_rd ();
  pa_rd_if layer_rd ();
  pa_rd_if debug_rd ();
  pa_mesh_if mesh ();
  pa_quad_if quad ();
  pa_pix_if pix ();
  pa_layer_if layers ();
  pa_out_if out ();
  pa_dbg_if cache_dbg ();

  // ==========================================================================
  // Frame control
  // ==========================================================================
  logic             underflow;
  logic             line_done;
  logic [IRQ_W-1:0] ctrl_evt;
  logic             cnt_frame;
  logic             cnt_abort;
  logic             cnt_pose_overrun;

  pa_frame_ctrl u_frame_ctrl (
      .clk             (clk_core),
      .rst_n           (rst_core_n),
      .enable          (cfg.enable),
      .disp_in_reset   (cfg.disp_in_reset),
      .frame_start     (cfg.frame_start),
      .frame_num       (cfg.frame_num),
      .slice_latch     (cfg.slice_latch),
      .latch_slice     (cfg.latch_slice),
      .vact            (cfg.disp.vact),
      .underflow       (underflow),
      .line_done       (line_done),
      .frame           (eye_frame),
      .in_frame        (in_frame),
      .evt             (ctrl_evt),
      .cnt_frame       (cnt_frame),
      .cnt_abort       (cnt_abort),
      .cnt_pose_overrun(cnt_pose_overrun)
  );

  // ==========================================================================
  // Fill path
  // ==========================================================================
  logic [IRQ_W-1:0] fill_evt;
  logic             cnt_tile_read;
  logic             cnt_tile_beat;
  logic             cnt_hdr_read;
  logic             cnt_tile_error;
  logic             cnt_hdr_error;
  logic             cnt_mesh_beat;
  logic             cnt_layer_beat;

  pa_fill_path u_fill_path (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .frame         (eye_frame),
      .cfg           (cfg.cfg),
      .axi           (axi),
      .fill_req      (fill_req),
      .fill_done     (fill_done),
      .hdr_pref      (pref),
      .mesh_rd       (mesh_rd),
      .layer_rd      (layer_rd),
      .debug_rd      (debug_rd),
      .evt           (fill_evt),
      .cnt_tile_read (cnt_tile_read),
      .cnt_tile_beat (cnt_tile_beat),
      .cnt_hdr_read  (cnt_hdr_read),
      .cnt_tile_error(cnt_tile_error),
      .cnt_hdr_error (cnt_hdr_error),
      .cnt_mesh_beat (cnt_mesh_beat),
      .cnt_layer_beat(cnt_layer_beat)
  );

  // ==========================================================================
  // Coordinates and lens mesh
  // ==========================================================================
  logic mesh_err_evt;
  logic mesh_beat;

  pa_mesh_fetch u_mesh_fetch (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .frame        (eye_frame),
      .cfg          (cfg.cfg),
      .disp         (cfg.disp),
      .rd           (mesh_rd),
      .mesh         (mesh),
      .mesh_err_evt (mesh_err_evt),
      .cnt_mesh_beat(mesh_beat)
  );

  // The scan-ahead generator is not built yet, so its mesh port is idle
  assign mesh.scan_rd_en  = 1'b0;
  assign mesh.scan_rd_row = '0;
  assign mesh.scan_rd_col = '0;

  pa_coord_gen u_coord_gen (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .frame   (eye_frame),
      .cfg     (cfg.cfg),
      .disp    (cfg.disp),
      .pose    (cfg.pose),
      .mesh    (mesh),
      .quad_out(quad)
  );

  // ==========================================================================
  // Tile cache and sampler
  // ==========================================================================
  // The scan-ahead prefetcher is not built yet, so nothing is prefetched.
  assign pref.tile_valid = '0;
  assign pref.tile_tx    = '0;
  assign pref.tile_ty    = '0;
  assign pref.hdr_valid  = 1'b0;
  assign pref.hdr_tx     = '0;
  assign pref.hdr_ty     = '0;

  logic [CNT_INC_W-1:0] cnt_pf_lookup;
  logic [CNT_INC_W-1:0] cnt_pf_duplicate;

  assign cnt_pf_lookup    = '0;
  assign cnt_pf_duplicate = '0;

  logic cnt_lookup;
  logic cnt_miss;
  logic cnt_prefetch_fill;
  logic cnt_lookup_stall;
  logic cnt_ticket_wait;
  logic cache_busy;

  pa_cache u_cache (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .frame            (eye_frame),
      .cfg              (cfg.cfg),
      .quad_in          (quad),
      .pref             (pref),
      .fill_req         (fill_req),
      .fill_done        (fill_done),
      .pix_out          (pix),
      .dbg              (cache_dbg),
      .cnt_lookup       (cnt_lookup),
      .cnt_miss         (cnt_miss),
      .cnt_prefetch_fill(cnt_prefetch_fill),
      .cnt_lookup_stall (cnt_lookup_stall),
      .cnt_ticket_wait  (cnt_ticket_wait),
      .busy             (cache_busy)
  );

  // ==========================================================================
  // Compositor
  // ==========================================================================
  // Layer fetch is not built yet. No layer delivers quads and the layer
  // read client stays idle.
  assign layers.valid = '0;
  assign layers.data = '0;
  assign layers.err = '0;

  assign layer_rd.req_valid = 1'b0;
  assign layer_rd.req_addr = '0;
  assign layer_rd.req_len = '0;
  assign layer_rd.req_tag = '0;

  logic cnt_quad_out;

  pa_compositor u_compositor (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .frame       (eye_frame),
      .cfg         (cfg.cfg),
      .pix_in      (pix),
      .layers      (layers),
      .out         (out),
      .cnt_quad_out(cnt_quad_out)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  logic cnt_substituted;

  pa_out_fifo u_out_fifo (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .clk_disp       (clk_disp),
      .rst_disp_n     (rst_disp_n),
      .in             (out),
      .frame          (eye_frame),
      .eye_en         (cfg.enable),
      .cfg_load       (cfg.frame_start),
      .fallback_color (cfg.cfg.fallback_color),
      .line_done      (line_done),
      .underflow      (underflow),
      .cnt_substituted(cnt_substituted),
      .disp           (disp),
      .stream         (stream)
  );

  // ==========================================================================
  // Debug window
  // ==========================================================================
  pa_dbg_route u_dbg_route (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .regs (dbg),
      .mem  (debug_rd),
      .cache(cache_dbg)
  );

  // ==========================================================================
  // Events and counters
  // ==========================================================================
  logic [NUM_COUNTERS-1:0] cnt_inc;

  assign cfg.evt = fill_evt | ctrl_evt | (IRQ_W'(mesh_err_evt) << IRQ_MESH_ERR);

  always_comb begin
    cnt_inc                     = '0;
    cnt_inc[CntFrames]          = cnt_frame;
    cnt_inc[CntAborts]          = cnt_abort;
    cnt_inc[CntUnderflows]      = underflow;
    cnt_inc[CntUnderflowPixels] = cnt_substituted;
    cnt_inc[CntTileErrors]      = cnt_tile_error;
    cnt_inc[CntHdrErrors]       = cnt_hdr_error;
    cnt_inc[CntMeshErrors]      = mesh_err_evt;
    cnt_inc[CntLayerErrors]     = 1'b0;
    cnt_inc[CntPoseOverruns]    = cnt_pose_overrun;
    cnt_inc[CntTileReads]       = cnt_tile_read;
    cnt_inc[CntTileBeats]       = cnt_tile_beat;
    cnt_inc[CntHdrReads]        = cnt_hdr_read;
    cnt_inc[CntMeshBeats]       = cnt_mesh_beat;
    cnt_inc[CntLayerBeats]      = cnt_layer_beat;
    cnt_inc[CntLookups]         = cnt_lookup;
    cnt_inc[CntMisses]          = cnt_miss;
    cnt_inc[CntPrefetchFills]   = cnt_prefetch_fill;
    cnt_inc[CntLookupStalls]    = cnt_lookup_stall;
    cnt_inc[CntTicketWaits]     = cnt_ticket_wait;
    cnt_inc[CntQuadsOut]        = cnt_quad_out;
  end

  pa_counters #(
      .PRESENT  (CntPresent),
      .QUAD_STEP(CntQuadStep)
  ) u_counters (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .inc  (cnt_inc),
      .cnt  (cnt)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Pose tags and validity are for software, because the generator is
  // gated by slices_latched. The cache busy flag is not needed for
  // sequencing. The mesh beat count comes from the fill path. Error
  // pixels and completed ticket numbers are not counted. The rest
  // belong to the scan-ahead generator and layer fetch, which are not
  // built yet.
  logic unused_status;
  assign unused_status = ^{
    cfg.pose_slice,
    cfg.pose_valid,
    cfg.pose_committed,
    cfg.pose_commit,
    cnt_pf_lookup,
    cnt_pf_duplicate,
    cache_busy,
    mesh_beat,
    pix.data.err,
    fill_done.done_ticket,
    mesh.scan_rd_top,
    mesh.scan_rd_bottom,
    pref.tile_ready,
    pref.hdr_ready,
    layers.ready,
    layer_rd.req_ready,
    layer_rd.rsp_valid,
    layer_rd.rsp_tag,
    layer_rd.rsp_data,
    layer_rd.rsp_last,
    layer_rd.rsp_err
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
