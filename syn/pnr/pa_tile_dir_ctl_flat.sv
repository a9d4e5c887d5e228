// ============================================================================
// pa_tile_dir_ctl_flat.sv : flat-port wrapper of the directory control
// ============================================================================

module pa_tile_dir_ctl_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic                 clk_core,
    input logic                 rst_core_n,
    input logic                 flush,
    input logic                 abort,
    input logic [PF_LEAD_W-1:0] pf_lead,

    // ========================================================================
    // Debug reads
    // ========================================================================
    input  logic                                    dbg_req_valid,
    output logic                                    dbg_req_ready,
    input  logic [      SLOT_W-1:0]                 dbg_req_slot,
    output logic                                    dbg_rsp_valid,
    output logic [  AXI_DATA_W-1:0]                 dbg_rsp_data,
    output logic [      SLOT_W-1:0]                 dbg_slot,
    output logic                                    dbg_pending,
    output logic                                    dbg_queued,
    input  logic [CACHE_HALVES-1:0]                 dbg_push,
    input  logic [CACHE_HALVES-1:0]                 dbg_rsp,
    input  logic [CACHE_HALVES-1:0][AXI_DATA_W-1:0] dbg_data,

    // ========================================================================
    // Demand lookups and touch positions
    // ========================================================================
    input  logic   [CACHE_HALVES-1:0] lookup_valid,
    input  logic   [CACHE_HALVES-1:0] lookup_ready,
    input  stamp_t                    lookup_epoch,
    output stamp_t                    epoch,
    output stamp_t                    pf_stamp,
    output stamp_t                    recent_floor,

    // ========================================================================
    // Tickets
    // ========================================================================
    input  logic    [CACHE_HALVES-1:0] alloc,
    output ticket_t [CACHE_HALVES-1:0] alloc_ticket,
    output ticket_t                    issued,

    // ========================================================================
    // Prefetched-unreferenced count
    // ========================================================================
    input  logic [CACHE_HALVES-1:0] pref_up,
    input  logic [CACHE_HALVES-1:0] pref_down,
    output logic                    pref_room,

    // ========================================================================
    // Events and status
    // ========================================================================
    input  logic [CACHE_HALVES-1:0] event_lookup,
    input  logic [CACHE_HALVES-1:0] event_miss,
    input  logic [CACHE_HALVES-1:0] event_prefetch_fill,
    input  logic [CACHE_HALVES-1:0] event_pf_late,
    input  logic [CACHE_HALVES-1:0] half_busy,
    input  logic                    fill_busy,
    output logic [   CNT_INC_W-1:0] cnt_lookup,
    output logic [   CNT_INC_W-1:0] cnt_miss,
    output logic [   CNT_INC_W-1:0] cnt_prefetch_fill,
    output logic [   CNT_INC_W-1:0] cnt_pf_late,
    output logic                    busy
);

  // ==========================================================================
  // Tickets, prefetch cap, debug reads and events
  // ==========================================================================
  pa_tile_dir_ctl u_ctl (
      .clk                (clk_core),
      .rst_n              (rst_core_n),
      .flush              (flush),
      .abort              (abort),
      .pf_lead            (pf_lead),
      .dbg_req_valid      (dbg_req_valid),
      .dbg_req_ready      (dbg_req_ready),
      .dbg_req_slot       (dbg_req_slot),
      .dbg_rsp_valid      (dbg_rsp_valid),
      .dbg_rsp_data       (dbg_rsp_data),
      .dbg_slot           (dbg_slot),
      .dbg_pending        (dbg_pending),
      .dbg_queued         (dbg_queued),
      .dbg_push           (dbg_push),
      .dbg_rsp            (dbg_rsp),
      .dbg_data           (dbg_data),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup_epoch       (lookup_epoch),
      .epoch              (epoch),
      .pf_stamp           (pf_stamp),
      .recent_floor       (recent_floor),
      .alloc              (alloc),
      .alloc_ticket       (alloc_ticket),
      .issued             (issued),
      .pref_up            (pref_up),
      .pref_down          (pref_down),
      .pref_room          (pref_room),
      .event_lookup       (event_lookup),
      .event_miss         (event_miss),
      .event_prefetch_fill(event_prefetch_fill),
      .event_pf_late      (event_pf_late),
      .half_busy          (half_busy),
      .fill_busy          (fill_busy),
      .cnt_lookup         (cnt_lookup),
      .cnt_miss           (cnt_miss),
      .cnt_prefetch_fill  (cnt_prefetch_fill),
      .cnt_pf_late        (cnt_pf_late),
      .busy               (busy)
  );

endmodule
