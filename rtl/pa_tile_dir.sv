// ============================================================================
// pa_tile_dir.sv : tag directory, allocation and fill tickets
// ============================================================================

// The directory is laid out in parts: the two halves, the fill-request
// merge and the control block with the tickets, the prefetch cap, the debug
// reads and the counter events. This body only connects them.
module pa_tile_dir
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           pa_frame_if.unit                      frame,
           pa_dir_if.dir                         dir,
           pa_pref_if.dir                        pref,
           pa_retire_if.dir                      retire,
           pa_fill_req_if.src                    fill_req,
           pa_fill_done_if.cache                 fill_done,
           pa_unit_dbg_if.unit                   dbg,
    output logic                 [CNT_INC_W-1:0] cnt_lookup,
    output logic                 [CNT_INC_W-1:0] cnt_miss,
    output logic                 [CNT_INC_W-1:0] cnt_prefetch_fill,
    output logic                 [CNT_INC_W-1:0] cnt_pf_late,
    input  logic                 [PF_LEAD_W-1:0] pf_lead,
    output logic                                 busy
);

  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);

  // ==========================================================================
  // Tickets, prefetch cap, debug reads and events
  // ==========================================================================
  logic    [      SLOT_W-1:0]                 dbg_slot;
  logic                                       dbg_pending;
  logic                                       dbg_queued;
  logic    [CACHE_HALVES-1:0]                 dbg_push;
  logic    [CACHE_HALVES-1:0]                 dbg_rsp;
  logic    [CACHE_HALVES-1:0][AXI_DATA_W-1:0] dbg_data;
  stamp_t                                     epoch;
  stamp_t                                     pf_stamp;
  stamp_t                                     recent_floor;
  logic    [CACHE_HALVES-1:0]                 alloc;
  ticket_t [CACHE_HALVES-1:0]                 alloc_ticket;
  ticket_t                                    next_ticket;
  logic    [CACHE_HALVES-1:0]                 pref_up;
  logic    [CACHE_HALVES-1:0]                 pref_down;
  logic                                       pref_room;
  logic    [CACHE_HALVES-1:0]                 ev_lookup;
  logic    [CACHE_HALVES-1:0]                 ev_miss;
  logic    [CACHE_HALVES-1:0]                 ev_pref_fill;
  logic    [CACHE_HALVES-1:0]                 ev_pf_late;
  logic    [CACHE_HALVES-1:0]                 queue_busy;
  logic                                       fill_busy;

  assign retire.issued = next_ticket;
  assign dir.issued    = next_ticket;

  pa_tile_dir_ctl u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (frame.flush),
      .abort              (frame.abort),
      .pf_lead            (pf_lead),
      .dbg_req_valid      (dbg.req_valid),
      .dbg_req_ready      (dbg.req_ready),
      .dbg_req_slot       (dbg.req_addr[SLOT_W-1:0]),
      .dbg_rsp_valid      (dbg.rsp_valid),
      .dbg_rsp_data       (dbg.rsp_data),
      .dbg_slot           (dbg_slot),
      .dbg_pending        (dbg_pending),
      .dbg_queued         (dbg_queued),
      .dbg_push           (dbg_push),
      .dbg_rsp            (dbg_rsp),
      .dbg_data           (dbg_data),
      .lookup_valid       (dir.req_valid),
      .lookup_ready       (dir.req_ready),
      .lookup_epoch       (dir.epoch),
      .epoch              (epoch),
      .pf_stamp           (pf_stamp),
      .recent_floor       (recent_floor),
      .alloc              (alloc),
      .alloc_ticket       (alloc_ticket),
      .issued             (next_ticket),
      .pref_up            (pref_up),
      .pref_down          (pref_down),
      .pref_room          (pref_room),
      .event_lookup       (ev_lookup),
      .event_miss         (ev_miss),
      .event_prefetch_fill(ev_pref_fill),
      .event_pf_late      (ev_pf_late),
      .half_busy          (queue_busy),
      .fill_busy          (fill_busy),
      .cnt_lookup         (cnt_lookup),
      .cnt_miss           (cnt_miss),
      .cnt_prefetch_fill  (cnt_prefetch_fill),
      .cnt_pf_late        (cnt_pf_late),
      .busy               (busy)
  );

  // ==========================================================================
  // Halves
  // ==========================================================================
  fill_req_t [CACHE_HALVES-1:0]                 fill_push_data;
  logic      [CACHE_HALVES-1:0]                 fill_room;
  logic      [CACHE_HALVES-1:0][FillCountW-1:0] fill_count;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    pa_tile_dir_half #(
        .HALF      (h),
        .FILL_DEPTH(FillDepth)
    ) u_half (
        .clk                (clk),
        .rst_n              (rst_n),
        .frame              (frame),
        .fill_done          (fill_done),
        .req_valid          (dir.req_valid[h]),
        .req_ready          (dir.req_ready[h]),
        .req_tx             (dir.req_tx[h]),
        .req_ty             (dir.req_ty[h]),
        .req_id             (dir.req_id[h]),
        .req_seq            (dir.req_seq[h]),
        .rsp_valid          (dir.rsp_valid[h]),
        .rsp_id             (dir.rsp_id[h]),
        .rsp_addr           (dir.rsp_addr[h]),
        .rsp_ticket         (dir.rsp_ticket[h]),
        .rsp_pending        (dir.rsp_pending[h]),
        .stalled            (dir.stalled[h]),
        .writeback_valid    (dir.pin_valid[h]),
        .writeback_addr     (dir.pin_addr[h]),
        .writeback_seq      (dir.pin_seq[h]),
        .pref_valid         (pref.tile_valid[h]),
        .pref_ready         (pref.tile_ready[h]),
        .pref_tx            (pref.tile_tx[h]),
        .pref_ty            (pref.tile_ty[h]),
        .drop_valid         (pref.tile_drop[h]),
        .drop_tx            (pref.drop_tx[h]),
        .drop_ty            (pref.drop_ty[h]),
        .drop_seq           (pref.drop_seq[h]),
        .dbg_slot           (dbg_slot),
        .dbg_pending        (dbg_pending),
        .dbg_queued         (dbg_queued),
        .dbg_push           (dbg_push[h]),
        .dbg_rsp            (dbg_rsp[h]),
        .dbg_data           (dbg_data[h]),
        .epoch              (epoch),
        .pf_stamp           (pf_stamp),
        .recent_floor       (recent_floor),
        .retired            (retire.retired),
        .pref_room          (pref_room),
        .pref_up            (pref_up[h]),
        .pref_down          (pref_down[h]),
        .alloc_ticket       (alloc_ticket[h]),
        .alloc              (alloc[h]),
        .alloc_fill         (fill_push_data[h]),
        .fill_room          (fill_room[h]),
        .fill_count         (fill_count[h]),
        .event_lookup       (ev_lookup[h]),
        .event_miss         (ev_miss[h]),
        .event_prefetch_fill(ev_pref_fill[h]),
        .event_pf_late      (ev_pf_late[h]),
        .busy               (queue_busy[h])
    );
  end

  // ==========================================================================
  // Fill requests
  // ==========================================================================
  // Each half queues its own requests, and the two are merged back into
  // strictly consecutive ticket order.
  pa_tile_dir_fill #(
      .FILL_DEPTH(FillDepth)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (frame.flush),
      .abort     (frame.abort),
      .alloc     (alloc),
      .alloc_fill(fill_push_data),
      .fill_room (fill_room),
      .fill_count(fill_count),
      .req_valid (fill_req.valid),
      .req_ready (fill_req.ready),
      .req_data  (fill_req.data),
      .busy      (fill_busy)
  );

endmodule
