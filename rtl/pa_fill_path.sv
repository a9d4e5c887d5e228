// ============================================================================
// pa_fill_path.sv : fill path of one eye
// ============================================================================

module pa_fill_path
  import pa_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           pa_frame_if.reader               frame,
    input  eye_cfg_t                        cfg,
           pa_axi_if.mgr                    axi,
           pa_fill_req_if.dst               fill_req,
           pa_fill_done_if.fill             fill_done,
           pa_pref_if.hdr                   hdr_pref,
           pa_rd_if.engine                  mesh_rd,
           pa_rd_if.engine                  layer_rd,
           pa_rd_if.engine                  debug_rd,
           pa_dbg_if.eye                    hdr_dbg,
    output logic                [IRQ_W-1:0] evt,
    output logic                            cnt_tile_read,
    output logic                            cnt_tile_beat,
    output logic                            cnt_hdr_read,
    output logic                            cnt_tile_error,
    output logic                            cnt_hdr_error,
    output logic                            cnt_mesh_beat,
    output logic                            cnt_layer_beat
);

  pa_rd_if hdr_rd ();
  pa_rd_if tile_rd ();
  pa_hdr_if hdr_lk ();
  pa_ring_if ring ();

  logic busy;
  logic ring_tile_err;
  logic cache_hdr_err;
  logic decomp_hdr_err;

  // ==========================================================================
  // AXI read engine
  // ==========================================================================
  pa_axi_rd u_axi_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi           (axi),
      .mesh_rd       (mesh_rd),
      .hdr_rd        (hdr_rd.engine),
      .tile_rd       (tile_rd.engine),
      .layer_rd      (layer_rd),
      .debug_rd      (debug_rd),
      .busy          (busy),
      .cnt_tile_read (cnt_tile_read),
      .cnt_tile_beat (cnt_tile_beat),
      .cnt_hdr_read  (cnt_hdr_read),
      .cnt_mesh_beat (cnt_mesh_beat),
      .cnt_layer_beat(cnt_layer_beat)
  );

  // ==========================================================================
  // Fill ring
  // ==========================================================================
  pa_fill_ring u_fill_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (frame.flush),
      .abort       (frame.abort),
      .fill_req    (fill_req),
      .hdr         (hdr_lk.ring),
      .tile_rsp    (tile_rd.mon),
      .ring        (ring.ring),
      .evt_tile_err(ring_tile_err)
  );

  // ==========================================================================
  // Header cache
  // ==========================================================================
  pa_hdr_cache u_hdr_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (frame.flush),
      .abort      (frame.abort),
      .eb_base    (cfg.eb_base),
      .hdr_base   (cfg.hdr_base),
      .src_w      (cfg.src_w),
      .lk         (hdr_lk.cache),
      .pref       (hdr_pref),
      .hdr_rd     (hdr_rd.client),
      .tile_rd    (tile_rd.client),
      .dbg        (hdr_dbg),
      .evt_hdr_err(cache_hdr_err)
  );

  // ==========================================================================
  // Tile decoder
  // ==========================================================================
  pa_decomp u_decomp (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (frame.flush),
      .abort         (frame.abort),
      .fallback_color(cfg.fallback_color),
      .ring          (ring.dec),
      .done          (fill_done),
      .cnt_hdr_error (cnt_hdr_error),
      .evt_hdr_err   (decomp_hdr_err)
  );

  // ==========================================================================
  // Status and events
  // ==========================================================================
  assign frame.rd_busy  = busy;
  assign cnt_tile_error = ring_tile_err;

  always_comb begin
    evt               = '0;
    evt[IRQ_TILE_ERR] = ring_tile_err;
    evt[IRQ_HDR_ERR]  = cache_hdr_err || decomp_hdr_err;
  end

  // verilator lint_off UNUSEDSIGNAL
  // The rest of the active set belongs to other units of the eye.
  logic unused_cfg;
  assign unused_cfg = ^{cfg, frame.run, frame.frame};
  // verilator lint_on UNUSEDSIGNAL

endmodule
