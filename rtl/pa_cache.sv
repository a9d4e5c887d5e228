// ============================================================================
// pa_cache.sv : tile cache and sampler of one eye
// ============================================================================

module pa_cache
  import pa_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           pa_frame_if.unit                      frame,
    input  eye_cfg_t                             cfg,
           pa_quad_if.dst                        quad_in,
           pa_pref_if.dir                        pref,
           pa_retire_if.dir                      retire,
           pa_retire_if.sampler                  retire_sampler,
           pa_fill_req_if.src                    fill_req,
           pa_fill_done_if.cache                 fill_done,
           pa_pix_if.src                         pix_out,
           pa_dbg_if.eye                         dbg,
    output logic                 [CNT_INC_W-1:0] cnt_lookup,
    output logic                 [CNT_INC_W-1:0] cnt_miss,
    output logic                 [CNT_INC_W-1:0] cnt_prefetch_fill,
    output logic                 [CNT_INC_W-1:0] cnt_pf_late,
    output logic                                 cnt_lookup_stall,
    output logic                                 cnt_ticket_wait,
    output logic                                 busy
);

  pa_dir_if dir_port ();
  pa_rec_if rec_lookup ();
  pa_rec_if rec_sampler ();
  pa_store_rd_if store_rd ();
  pa_unit_dbg_if store_dbg ();
  pa_unit_dbg_if dir_dbg ();

  logic lookup_busy;
  logic unused_cfg;
  logic queue_busy;
  logic sampler_busy;
  logic dir_busy;

  // ==========================================================================
  // Lookup and directory
  // ==========================================================================
  pa_tile_lookup u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame           (frame),
      .src_width       (cfg.src_w),
      .src_height      (cfg.src_h),
      .border_mode     (cfg.border_mode),
      .quad_in         (quad_in),
      .dir             (dir_port),
      .fill            (fill_done),
      .rec_out         (rec_lookup),
      .cnt_lookup_stall(cnt_lookup_stall),
      .busy            (lookup_busy)
  );

  pa_tile_dir u_dir (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame            (frame),
      .dir              (dir_port),
      .pref             (pref),
      .retire           (retire),
      .fill_req         (fill_req),
      .fill_done        (fill_done),
      .dbg              (dir_dbg),
      .cnt_lookup       (cnt_lookup),
      .cnt_miss         (cnt_miss),
      .cnt_prefetch_fill(cnt_prefetch_fill),
      .cnt_pf_late      (cnt_pf_late),
      .pf_lead          (cfg.pf_lead),
      .busy             (dir_busy)
  );

  // ==========================================================================
  // Queue, store and sampler
  // ==========================================================================
  pa_sample_queue u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (frame),
      .rec_in (rec_lookup),
      .rec_out(rec_sampler),
      .busy   (queue_busy)
  );

  pa_tile_store u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .fill (fill_done),
      .rd   (store_rd),
      .dbg  (store_dbg)
  );

  pa_sampler u_sampler (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame          (frame),
      .border_color   (cfg.border_color),
      .fallback_color (cfg.fallback_color),
      .rec_in         (rec_sampler),
      .fill           (fill_done),
      .store          (store_rd),
      .retire         (retire_sampler),
      .pix_out        (pix_out),
      .cnt_ticket_wait(cnt_ticket_wait),
      .busy           (sampler_busy)
  );

  // ==========================================================================
  // Debug reads
  // ==========================================================================
  pa_cache_dbg u_dbg (
      .clk  (clk),
      .rst_n(rst_n),
      .dbg  (dbg),
      .store(store_dbg),
      .dir  (dir_dbg)
  );

  // The cache uses only the source size, border mode and colors
  assign unused_cfg = ^{cfg.eb_base, cfg.hdr_base, cfg.mesh_en, cfg.mesh_base, cfg.cell_w,
                        cfg.cell_h, cfg.dither, cfg.layer};

  assign busy = lookup_busy || queue_busy || sampler_busy || dir_busy;

endmodule
