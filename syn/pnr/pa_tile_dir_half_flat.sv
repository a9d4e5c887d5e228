// ============================================================================
// pa_tile_dir_half_flat.sv : flat-port wrapper of one directory half
// ============================================================================

module pa_tile_dir_half_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    localparam int unsigned FILL_DEPTH   = 4,
    localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1)
) (
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and fill completion
    // ========================================================================
    input logic                   frame_flush,
    input logic                   frame_run,
    input logic                   frame_abort,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic                   fill_done_valid,
    input logic [   TICKET_W-1:0] fill_done_ticket,
    input logic [     SLOT_W-1:0] fill_done_slot,
    input logic                   fill_done_err,

    // ========================================================================
    // Demand lookup and pin write-back
    // ========================================================================
    input  logic                      req_valid,
    output logic                      req_ready,
    input  logic       [TILE_X_W-1:0] req_tx,
    input  logic       [TILE_Y_W-1:0] req_ty,
    input  rtt_id_t                   req_id,
    input  seq_t                      req_seq,
    output logic                      rsp_valid,
    output rtt_id_t                   rsp_id,
    output half_addr_t                rsp_addr,
    output ticket_t                   rsp_ticket,
    output logic                      rsp_pending,
    output logic                      stalled,
    input  logic                      writeback_valid,
    input  half_addr_t                writeback_addr,
    input  seq_t                      writeback_seq,

    // ========================================================================
    // Prefetch lookup and drop report
    // ========================================================================
    input  logic                pref_valid,
    output logic                pref_ready,
    input  logic [TILE_X_W-1:0] pref_tx,
    input  logic [TILE_Y_W-1:0] pref_ty,
    output logic                drop_valid,
    output logic [TILE_X_W-1:0] drop_tx,
    output logic [TILE_Y_W-1:0] drop_ty,
    output seq_t                drop_seq,

    // ========================================================================
    // Debug reads
    // ========================================================================
    input  logic [    SLOT_W-1:0] dbg_slot,
    input  logic                  dbg_pending,
    input  logic                  dbg_queued,
    output logic                  dbg_push,
    output logic                  dbg_rsp,
    output logic [AXI_DATA_W-1:0] dbg_data,

    // ========================================================================
    // Replacement age, prefetch budget and allocation
    // ========================================================================
    input  stamp_t                       epoch,
    input  stamp_t                       pf_stamp,
    input  stamp_t                       recent_floor,
    input  seq_t                         retired,
    input  logic                         pref_room,
    output logic                         pref_up,
    output logic                         pref_down,
    input  ticket_t                      alloc_ticket,
    output logic                         alloc,
    output fill_req_t                    alloc_fill,
    input  logic                         fill_room,
    input  logic      [FILL_COUNT_W-1:0] fill_count,

    // ========================================================================
    // Counter events and status
    // ========================================================================
    output logic event_lookup,
    output logic event_miss,
    output logic event_prefetch_fill,
    output logic event_pf_late,
    output logic busy
);

  pa_frame_if frame ();
  pa_fill_done_if fill_done ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush           = frame_flush;
  assign frame.run             = frame_run;
  assign frame.abort           = frame_abort;
  assign frame.frame           = frame_num;

  // Only the tile store reads the store write, so it is tied off here rather
  // than given about 1,900 pins.
  assign fill_done.wr_valid    = '0;
  assign fill_done.wr_slot     = '0;
  assign fill_done.wr_data     = '0;
  assign fill_done.done_valid  = fill_done_valid;
  assign fill_done.done_ticket = fill_done_ticket;
  assign fill_done.done_slot   = fill_done_slot;
  assign fill_done.done_err    = fill_done_err;

  // ==========================================================================
  // Directory half
  // ==========================================================================
  // The halves differ only in the slot bit that HALF sets, so one of them
  // stands for the pair.
  pa_tile_dir_half #(
      .HALF      (0),
      .FILL_DEPTH(FILL_DEPTH)
  ) u_half (
      .clk                (clk_core),
      .rst_n              (rst_core_n),
      .frame              (frame),
      .fill_done          (fill_done),
      .req_valid          (req_valid),
      .req_ready          (req_ready),
      .req_tx             (req_tx),
      .req_ty             (req_ty),
      .req_id             (req_id),
      .req_seq            (req_seq),
      .rsp_valid          (rsp_valid),
      .rsp_id             (rsp_id),
      .rsp_addr           (rsp_addr),
      .rsp_ticket         (rsp_ticket),
      .rsp_pending        (rsp_pending),
      .stalled            (stalled),
      .writeback_valid    (writeback_valid),
      .writeback_addr     (writeback_addr),
      .writeback_seq      (writeback_seq),
      .pref_valid         (pref_valid),
      .pref_ready         (pref_ready),
      .pref_tx            (pref_tx),
      .pref_ty            (pref_ty),
      .drop_valid         (drop_valid),
      .drop_tx            (drop_tx),
      .drop_ty            (drop_ty),
      .drop_seq           (drop_seq),
      .dbg_slot           (dbg_slot),
      .dbg_pending        (dbg_pending),
      .dbg_queued         (dbg_queued),
      .dbg_push           (dbg_push),
      .dbg_rsp            (dbg_rsp),
      .dbg_data           (dbg_data),
      .epoch              (epoch),
      .pf_stamp           (pf_stamp),
      .recent_floor       (recent_floor),
      .retired            (retired),
      .pref_room          (pref_room),
      .pref_up            (pref_up),
      .pref_down          (pref_down),
      .alloc_ticket       (alloc_ticket),
      .alloc              (alloc),
      .alloc_fill         (alloc_fill),
      .fill_room          (fill_room),
      .fill_count         (fill_count),
      .event_lookup       (event_lookup),
      .event_miss         (event_miss),
      .event_prefetch_fill(event_prefetch_fill),
      .event_pf_late      (event_pf_late),
      .busy               (busy)
  );

endmodule
