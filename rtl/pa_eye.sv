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
  // Unit interfaces
  // ==========================================================================
  pa_frame_if eye_frame ();
  pa_fill_req_if fill_req ();
  pa_fill_done_if fill_done ();
  pa_pref_if pref ();
  pa_retire_if retire ();
  pa_rd_if mesh_rd ();
  pa_rd_if layer_rd ();
  pa_rd_if debug_rd ();
  pa_mesh_if mesh ();
  pa_quad_if quad ();
  pa_pix_if pix ();
  pa_layer_if layers ();
  pa_out_if out ();
  pa_dbg_if cache_dbg ();
  pa_dbg_if hdr_dbg ();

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
      .hdr_dbg       (hdr_dbg),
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

  logic [CNT_INC_W-1:0] cnt_pf_lookup;
  logic [CNT_INC_W-1:0] cnt_pf_duplicate;
  logic [CNT_INC_W-1:0] cnt_pf_retry;
  logic [CNT_INC_W-1:0] cnt_pf_retry_lost;

  pa_scan_ahead u_scan_ahead (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .frame            (eye_frame),
      .slices_latched   (eye_frame.slices_latched),
      .cfg              (cfg.cfg),
      .disp             (cfg.disp),
      .slice_latch      (cfg.slice_latch),
      .latch_slice      (cfg.latch_slice),
      .pose             (cfg.pose),
      .pose_committed   (cfg.pose_committed),
      .pose_commit      (cfg.pose_commit),
      .mesh             (mesh),
      .mesh_release     (mesh.coord_release),
      .demand           (quad),
      .retire           (retire),
      .pref             (pref),
      .cnt_pf_lookup    (cnt_pf_lookup),
      .cnt_pf_duplicate (cnt_pf_duplicate),
      .cnt_pf_retry     (cnt_pf_retry),
      .cnt_pf_retry_lost(cnt_pf_retry_lost)
  );

  // ==========================================================================
  // Tile cache and sampler
  // ==========================================================================
  logic [CNT_INC_W-1:0] cnt_lookup;
  logic [CNT_INC_W-1:0] cnt_miss;
  logic [CNT_INC_W-1:0] cnt_prefetch_fill;
  logic [CNT_INC_W-1:0] cnt_pf_late;
  logic                 cnt_lookup_stall;
  logic                 cnt_ticket_wait;
  logic                 cache_busy;

  pa_cache u_cache (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .frame            (eye_frame),
      .cfg              (cfg.cfg),
      .quad_in          (quad),
      .pref             (pref),
      .retire           (retire),
      .retire_sampler   (retire),
      .fill_req         (fill_req),
      .fill_done        (fill_done),
      .pix_out          (pix),
      .dbg              (cache_dbg),
      .cnt_lookup       (cnt_lookup),
      .cnt_miss         (cnt_miss),
      .cnt_prefetch_fill(cnt_prefetch_fill),
      .cnt_pf_late      (cnt_pf_late),
      .cnt_lookup_stall (cnt_lookup_stall),
      .cnt_ticket_wait  (cnt_ticket_wait),
      .busy             (cache_busy)
  );

  // ==========================================================================
  // Compositor
  // ==========================================================================
  logic layer_err_evt;

  pa_layer_fetch u_layer_fetch (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .frame  (eye_frame),
      .cfg    (cfg.cfg),
      .disp   (cfg.disp),
      .rd     (layer_rd),
      .layers (layers),
      .err_evt(layer_err_evt)
  );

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
      .cache(cache_dbg),
      .hdr  (hdr_dbg)
  );

  // ==========================================================================
  // Events and counters
  // ==========================================================================
  localparam logic [NUM_COUNTERS-1:0] CntPresent = NUM_COUNTERS'((64'(1) << CNT_LISTED) - 1);

  logic [NUM_COUNTERS-1:0][CNT_INC_W-1:0] cnt_inc;

  assign cfg.evt = fill_evt | ctrl_evt | (IRQ_W'(mesh_err_evt) << IRQ_MESH_ERR)
      | (IRQ_W'(layer_err_evt) << IRQ_LAYER_ERR);

  always_comb begin
    cnt_inc                       = '0;
    cnt_inc[CNT_FRAMES]           = CNT_INC_W'(cnt_frame);
    cnt_inc[CNT_ABORTS]           = CNT_INC_W'(cnt_abort);
    cnt_inc[CNT_UNDERFLOWS]       = CNT_INC_W'(underflow);
    cnt_inc[CNT_UNDERFLOW_PIXELS] = cnt_substituted ? CNT_INC_W'(QUAD_PIX) : '0;
    cnt_inc[CNT_TILE_ERRORS]      = CNT_INC_W'(cnt_tile_error);
    cnt_inc[CNT_HDR_ERRORS]       = CNT_INC_W'(cnt_hdr_error);
    cnt_inc[CNT_MESH_ERRORS]      = CNT_INC_W'(mesh_err_evt);
    cnt_inc[CNT_LAYER_ERRORS]     = CNT_INC_W'(layer_err_evt);
    cnt_inc[CNT_POSE_OVERRUNS]    = CNT_INC_W'(cnt_pose_overrun);
    cnt_inc[CNT_TILE_READS]       = CNT_INC_W'(cnt_tile_read);
    cnt_inc[CNT_TILE_BEATS]       = CNT_INC_W'(cnt_tile_beat);
    cnt_inc[CNT_HDR_READS]        = CNT_INC_W'(cnt_hdr_read);
    cnt_inc[CNT_MESH_BEATS]       = CNT_INC_W'(cnt_mesh_beat);
    cnt_inc[CNT_LAYER_BEATS]      = CNT_INC_W'(cnt_layer_beat);
    cnt_inc[CNT_LOOKUPS]          = cnt_lookup;
    cnt_inc[CNT_MISSES]           = cnt_miss;
    cnt_inc[CNT_PREFETCH_FILLS]   = cnt_prefetch_fill;
    cnt_inc[CNT_LOOKUP_STALLS]    = CNT_INC_W'(cnt_lookup_stall);
    cnt_inc[CNT_TICKET_WAITS]     = CNT_INC_W'(cnt_ticket_wait);
    cnt_inc[CNT_QUADS_OUT]        = CNT_INC_W'(cnt_quad_out);
    cnt_inc[CNT_PF_LOOKUPS]       = cnt_pf_lookup;
    cnt_inc[CNT_PF_DUPLICATES]    = cnt_pf_duplicate;
    cnt_inc[CNT_PF_LATE]          = cnt_pf_late;
    cnt_inc[CNT_PF_RETRIES]       = cnt_pf_retry;
    cnt_inc[CNT_PF_RETRY_LOST]    = cnt_pf_retry_lost;
  end

  pa_counters #(
      .PRESENT(CntPresent)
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
  // pixels and completed ticket numbers are not counted.
  logic unused_status;
  assign unused_status = ^{
    cfg.pose_slice,
    cfg.pose_valid,
    cache_busy,
    mesh_beat,
    pix.data.err,
    fill_done.done_ticket
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
