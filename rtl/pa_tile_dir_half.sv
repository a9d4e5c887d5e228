// ============================================================================
// pa_tile_dir_half.sv : lookup pipeline of one directory half
// ============================================================================

// The half is laid out in parts: the request queue with the select stage,
// the slot arrays (one module per way and the set select), the tag match
// and victim choice of the read stage and the write stage. This body only
// connects them.
module pa_tile_dir_half
  import pa_pkg::*;
  import pa_cache_pkg::*;
  import pa_tile_dir_pkg::*;
#(
    parameter int unsigned HALF       = 0,
    parameter int unsigned FILL_DEPTH = 4
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
           pa_frame_if.unit                                 frame,
           pa_fill_done_if.cache                            fill_done,
    input  logic                                            req_valid,
    output logic                                            req_ready,
    input  logic                 [            TILE_X_W-1:0] req_tx,
    input  logic                 [            TILE_Y_W-1:0] req_ty,
    input  rtt_id_t                                         req_id,
    input  seq_t                                            req_seq,
    output logic                                            rsp_valid,
    output rtt_id_t                                         rsp_id,
    output half_addr_t                                      rsp_addr,
    output ticket_t                                         rsp_ticket,
    output logic                                            rsp_pending,
    output logic                                            stalled,
    input  logic                                            writeback_valid,
    input  half_addr_t                                      writeback_addr,
    input  seq_t                                            writeback_seq,
    input  logic                                            pref_valid,
    output logic                                            pref_ready,
    input  logic                 [            TILE_X_W-1:0] pref_tx,
    input  logic                 [            TILE_Y_W-1:0] pref_ty,
    output logic                                            drop_valid,
    output logic                 [            TILE_X_W-1:0] drop_tx,
    output logic                 [            TILE_Y_W-1:0] drop_ty,
    output seq_t                                            drop_seq,
    input  logic                 [              SLOT_W-1:0] dbg_slot,
    input  logic                                            dbg_pending,
    input  logic                                            dbg_queued,
    output logic                                            dbg_push,
    output logic                                            dbg_rsp,
    output logic                 [          AXI_DATA_W-1:0] dbg_data,
    input  stamp_t                                          epoch,
    input  stamp_t                                          pf_stamp,
    input  stamp_t                                          recent_floor,
    input  seq_t                                            retired,
    input  logic                                            pref_room,
    output logic                                            pref_up,
    output logic                                            pref_down,
    input  ticket_t                                         alloc_ticket,
    output logic                                            alloc,
    output fill_req_t                                       alloc_fill,
    input  logic                                            fill_room,
    input  logic                 [$clog2(FILL_DEPTH+1)-1:0] fill_count,
    output logic                                            event_lookup,
    output logic                                            event_miss,
    output logic                                            event_prefetch_fill,
    output logic                                            event_pf_late,
    output logic                                            busy
);

  // ==========================================================================
  // Request queue and select stage
  // ==========================================================================
  dir_req_t s_req;
  set_t     s_set;
  logic     s_load;
  logic     r_valid;
  dir_req_t r_req;
  tag_t     r_tag;
  logic     r_hold;
  logic     dbg_direct;
  logic     dbg_direct_read;
  logic     dbg_direct_write;

  // Write stage
  logic       w_valid;
  dir_req_t   w_req;
  tag_t       w_tag;
  set_t       w_set;
  logic       w_done;
  logic       w_replay;
  logic       do_hit;
  logic       do_alloc;
  way_t       hit_way;
  way_t       victim;
  logic       is_demand;
  logic       is_prefetch;
  logic       is_debug;
  stamp_t     touch_stamp;
  logic       merge;
  logic       hit_pending;
  logic       no_victim;
  logic       exclude_valid;
  logic       done_here;
  set_t       done_set;
  way_t       done_way;
  logic       pin_here;
  set_t       pin_set;
  way_t       pin_way;

  // Set copy of the read stage
  set_t                       r_set;
  dir_slot_t [CACHE_WAYS-1:0] r_way;
  way_t                       r_newest;

  pa_tile_dir_queue #(
      .HALF      (HALF),
      .FILL_DEPTH(FILL_DEPTH)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (frame.flush),
      .abort           (frame.abort),
      .run             (frame.run),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req_tx          (req_tx),
      .req_ty          (req_ty),
      .req_id          (req_id),
      .req_seq         (req_seq),
      .pref_valid      (pref_valid),
      .pref_ready      (pref_ready),
      .pref_tx         (pref_tx),
      .pref_ty         (pref_ty),
      .pref_room       (pref_room),
      .fill_count      (fill_count),
      .dbg_slot        (dbg_slot),
      .dbg_pending     (dbg_pending),
      .dbg_queued      (dbg_queued),
      .dbg_push        (dbg_push),
      .dbg_direct      (dbg_direct),
      .dbg_direct_read (dbg_direct_read),
      .dbg_direct_write(dbg_direct_write),
      .busy            (busy),
      .s_req           (s_req),
      .s_set           (s_set),
      .s_load          (s_load),
      .r_set           (r_set),
      .r_valid         (r_valid),
      .r_req           (r_req),
      .r_tag           (r_tag),
      .r_hold          (r_hold),
      .w_done          (w_done),
      .w_replay        (w_replay),
      .do_alloc        (do_alloc),
      .w_set           (w_set),
      .w_tag           (w_tag)
  );

  // ==========================================================================
  // Slot arrays and set copy
  // ==========================================================================
  pa_tile_dir_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (frame.flush),
      .select_valid   (s_load),
      .select_set     (s_set),
      .read_set       (r_set),
      .read_ways      (r_way),
      .read_newest    (r_newest),
      .done_valid     (done_here),
      .done_set       (done_set),
      .done_way       (done_way),
      .done_error     (fill_done.done_err),
      .writeback_valid(pin_here),
      .writeback_set  (pin_set),
      .writeback_way  (pin_way),
      .writeback_seq  (writeback_seq),
      .writeback_stamp(epoch),
      .write_set      (w_set),
      .write_tag      (w_tag),
      .write_seq      (w_req.seq),
      .write_stamp    (touch_stamp),
      .write_demand   (is_demand),
      .write_prefetch (is_prefetch),
      .hit_valid      (do_hit),
      .hit_way        (hit_way),
      .alloc_valid    (do_alloc),
      .alloc_way      (victim),
      .alloc_ticket   (alloc_ticket)
  );

  // ==========================================================================
  // Read stage
  // ==========================================================================
  // The read stage resolves the tag match and the victim from the copy,
  // so the write stage only chooses the outcome.
  logic [CACHE_WAYS-1:0]       r_hit_vec;
  way_t                        r_hit_way;
  logic                        r_victim_found;
  way_t                        r_victim;
  logic                        r_victim_pref;
  logic                        r_victim_live;
  seq_t [           1:0]       r_pin_part;

  pa_tile_dir_read u_read (
      .ways             (r_way),
      .newest           (r_newest),
      .tag              (r_tag),
      .recent_floor     (recent_floor),
      .retired          (retired),
      .exclude_valid    (exclude_valid),
      .exclude_way      (hit_way),
      .hit_ways         (r_hit_vec),
      .hit_way          (r_hit_way),
      .victim_found     (r_victim_found),
      .victim           (r_victim),
      .victim_prefetched(r_victim_pref),
      .victim_live      (r_victim_live),
      .pin_parts        (r_pin_part)
  );

  // ==========================================================================
  // Write stage
  // ==========================================================================
  pa_tile_dir_write #(
      .HALF(HALF)
  ) u_write (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (frame.flush),
      .abort              (frame.abort),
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
      .fill_done_valid    (fill_done.done_valid),
      .fill_done_slot     (fill_done.done_slot),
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

  // verilator lint_off UNUSEDSIGNAL
  // The request of the select stage, the direct debug read and the debug,
  // merge and pending flags of the write stage are read by the checkers,
  // cover points and testbenches only, and the slots take only the sequence
  // number of the request of the write stage.
  logic unused_flags;
  assign unused_flags = ^{s_req, dbg_direct, is_debug, merge, hit_pending, no_victim, w_valid,
                          w_req};
  // verilator lint_on UNUSEDSIGNAL

endmodule
