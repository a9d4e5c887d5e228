// ============================================================================
// pa_tile_dir_write_flat.sv : flat-port wrapper of the write stage of one
// directory half
// ============================================================================

module pa_tile_dir_write_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
  import pa_tile_dir_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic flush,
    input logic abort,

    // ========================================================================
    // Read stage
    // ========================================================================
    input logic                       r_valid,
    input logic                       r_hold,
    input dir_req_t                   r_req,
    input tag_t                       r_tag,
    input set_t                       r_set,
    input dir_slot_t [CACHE_WAYS-1:0] r_way,
    input logic      [CACHE_WAYS-1:0] r_hit_vec,
    input way_t                       r_hit_way,
    input logic                       r_victim_found,
    input way_t                       r_victim,
    input logic                       r_victim_pref,
    input logic                       r_victim_live,
    input seq_t      [           1:0] r_pin_part,
    input logic                       dbg_direct_read,
    input logic                       dbg_direct_write,

    // ========================================================================
    // Write stage outcome
    // ========================================================================
    output logic     w_valid,
    output dir_req_t w_req,
    output tag_t     w_tag,
    output set_t     w_set,
    output logic     w_done,
    output logic     w_replay,
    output logic     do_hit,
    output logic     do_alloc,
    output way_t     hit_way,
    output way_t     victim,
    output logic     is_demand,
    output logic     is_prefetch,
    output logic     is_debug,
    output stamp_t   touch_stamp,
    output logic     merge,
    output logic     hit_pending,
    output logic     no_victim,
    output logic     exclude_valid,

    // ========================================================================
    // Slot writes of a fill completion and a table write-back
    // ========================================================================
    input  logic                   fill_done_valid,
    input  logic      [SLOT_W-1:0] fill_done_slot,
    input  logic                   writeback_valid,
    input  half_addr_t             writeback_addr,
    input  seq_t                   writeback_seq,
    output logic                   done_here,
    output set_t                   done_set,
    output way_t                   done_way,
    output logic                   pin_here,
    output set_t                   pin_set,
    output way_t                   pin_way,

    // ========================================================================
    // Replacement age, prefetch budget and allocation
    // ========================================================================
    input  stamp_t    epoch,
    input  stamp_t    pf_stamp,
    input  logic      pref_room,
    input  logic      fill_room,
    input  ticket_t   alloc_ticket,
    output logic      alloc,
    output fill_req_t alloc_fill,
    output logic      pref_up,
    output logic      pref_down,

    // ========================================================================
    // Lookup response, dropped prefetch, debug readback and events
    // ========================================================================
    output logic                       rsp_valid,
    output rtt_id_t                    rsp_id,
    output half_addr_t                 rsp_addr,
    output ticket_t                    rsp_ticket,
    output logic                       rsp_pending,
    output logic                       stalled,
    output logic                       drop_valid,
    output logic       [TILE_X_W-1:0]  drop_tx,
    output logic       [TILE_Y_W-1:0]  drop_ty,
    output seq_t                       drop_seq,
    output logic                       dbg_rsp,
    output logic       [AXI_DATA_W-1:0] dbg_data,
    output logic                       event_lookup,
    output logic                       event_miss,
    output logic                       event_prefetch_fill,
    output logic                       event_pf_late
);

  // ==========================================================================
  // Write stage
  // ==========================================================================
  // The halves differ only in the slot bit that HALF sets, so one of them
  // stands for the pair.
  pa_tile_dir_write #(
      .HALF(0)
  ) u_write (
      .clk                (clk_core),
      .rst_n              (rst_core_n),
      .flush              (flush),
      .abort              (abort),
      .r_valid            (r_valid),
      .r_hold             (r_hold),
      .r_req              (r_req),
      .r_tag              (r_tag),
      .r_set              (r_set),
      .r_way              (r_way),
      .r_hit_vec          (r_hit_vec),
      .r_hit_way          (r_hit_way),
      .r_victim_found     (r_victim_found),
      .r_victim           (r_victim),
      .r_victim_pref      (r_victim_pref),
      .r_victim_live      (r_victim_live),
      .r_pin_part         (r_pin_part),
      .dbg_direct_read    (dbg_direct_read),
      .dbg_direct_write   (dbg_direct_write),
      .w_valid            (w_valid),
      .w_req              (w_req),
      .w_tag              (w_tag),
      .w_set              (w_set),
      .w_done             (w_done),
      .w_replay           (w_replay),
      .do_hit             (do_hit),
      .do_alloc           (do_alloc),
      .hit_way            (hit_way),
      .victim             (victim),
      .is_demand          (is_demand),
      .is_prefetch        (is_prefetch),
      .is_debug           (is_debug),
      .touch_stamp        (touch_stamp),
      .merge              (merge),
      .hit_pending        (hit_pending),
      .no_victim          (no_victim),
      .exclude_valid      (exclude_valid),
      .fill_done_valid    (fill_done_valid),
      .fill_done_slot     (fill_done_slot),
      .writeback_valid    (writeback_valid),
      .writeback_addr     (writeback_addr),
      .writeback_seq      (writeback_seq),
      .done_here          (done_here),
      .done_set           (done_set),
      .done_way           (done_way),
      .pin_here           (pin_here),
      .pin_set            (pin_set),
      .pin_way            (pin_way),
      .epoch              (epoch),
      .pf_stamp           (pf_stamp),
      .pref_room          (pref_room),
      .fill_room          (fill_room),
      .alloc_ticket       (alloc_ticket),
      .alloc              (alloc),
      .alloc_fill         (alloc_fill),
      .pref_up            (pref_up),
      .pref_down          (pref_down),
      .rsp_valid          (rsp_valid),
      .rsp_id             (rsp_id),
      .rsp_addr           (rsp_addr),
      .rsp_ticket         (rsp_ticket),
      .rsp_pending        (rsp_pending),
      .stalled            (stalled),
      .drop_valid         (drop_valid),
      .drop_tx            (drop_tx),
      .drop_ty            (drop_ty),
      .drop_seq           (drop_seq),
      .dbg_rsp            (dbg_rsp),
      .dbg_data           (dbg_data),
      .event_lookup       (event_lookup),
      .event_miss         (event_miss),
      .event_prefetch_fill(event_prefetch_fill),
      .event_pf_late      (event_pf_late)
  );

endmodule
