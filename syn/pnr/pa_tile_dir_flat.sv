// ============================================================================
// pa_tile_dir_flat.sv : flat-port wrapper of the tag directory for layout
// ============================================================================

module pa_tile_dir_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and prefetch lead
    // ========================================================================
    input logic                   frame_flush,
    input logic                   frame_run,
    input logic                   frame_abort,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic [  PF_LEAD_W-1:0] pf_lead,

    // ========================================================================
    // Demand lookups and pin write-back
    // ========================================================================
    input  logic       [CACHE_HALVES-1:0]               dir_req_valid,
    output logic       [CACHE_HALVES-1:0]               dir_req_ready,
    input  logic       [CACHE_HALVES-1:0][TILE_X_W-1:0] dir_req_tx,
    input  logic       [CACHE_HALVES-1:0][TILE_Y_W-1:0] dir_req_ty,
    input  rtt_id_t    [CACHE_HALVES-1:0]               dir_req_id,
    input  seq_t       [CACHE_HALVES-1:0]               dir_req_seq,
    input  stamp_t                                      dir_epoch,
    output logic       [CACHE_HALVES-1:0]               dir_rsp_valid,
    output rtt_id_t    [CACHE_HALVES-1:0]               dir_rsp_id,
    output half_addr_t [CACHE_HALVES-1:0]               dir_rsp_addr,
    output ticket_t    [CACHE_HALVES-1:0]               dir_rsp_ticket,
    output logic       [CACHE_HALVES-1:0]               dir_rsp_pending,
    output logic       [CACHE_HALVES-1:0]               dir_stalled,
    output ticket_t                                     dir_issued,
    input  logic       [CACHE_HALVES-1:0]               dir_pin_valid,
    input  half_addr_t [CACHE_HALVES-1:0]               dir_pin_addr,
    input  seq_t       [CACHE_HALVES-1:0]               dir_pin_seq,

    // ========================================================================
    // Tile prefetch
    // ========================================================================
    input  logic [CACHE_HALVES-1:0]                 pref_tile_valid,
    output logic [CACHE_HALVES-1:0]                 pref_tile_ready,
    input  logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] pref_tile_tx,
    input  logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] pref_tile_ty,
    output logic [CACHE_HALVES-1:0]                 pref_tile_drop,
    output logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] pref_drop_tx,
    output logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] pref_drop_ty,
    output logic [CACHE_HALVES-1:0][QUAD_SEQ_W-1:0] pref_drop_seq,

    // ========================================================================
    // Retire count and tickets
    // ========================================================================
    input  logic [QUAD_SEQ_W-1:0] retired,
    output logic [  TICKET_W-1:0] issued,

    // ========================================================================
    // Fill requests and completion
    // ========================================================================
    output logic                     fill_req_valid,
    input  logic                     fill_req_ready,
    output fill_req_t                fill_req_data,
    input  logic                     fill_done_valid,
    input  logic      [TICKET_W-1:0] fill_done_ticket,
    input  logic      [  SLOT_W-1:0] fill_done_slot,
    input  logic                     fill_done_err,

    // ========================================================================
    // Debug reads
    // ========================================================================
    input  logic                       dbg_req_valid,
    output logic                       dbg_req_ready,
    input  logic [UNIT_DBG_ADDR_W-1:0] dbg_req_addr,
    output logic                       dbg_rsp_valid,
    output logic [     AXI_DATA_W-1:0] dbg_rsp_data,

    // ========================================================================
    // Counters and status
    // ========================================================================
    output logic [CNT_INC_W-1:0] cnt_lookup,
    output logic [CNT_INC_W-1:0] cnt_miss,
    output logic [CNT_INC_W-1:0] cnt_prefetch_fill,
    output logic [CNT_INC_W-1:0] cnt_pf_late,
    output logic                 busy
);

  pa_frame_if frame ();
  pa_dir_if dir ();
  pa_pref_if pref ();
  pa_retire_if retire ();
  pa_fill_req_if fill_req ();
  pa_fill_done_if fill_done ();
  pa_unit_dbg_if dbg ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush           = frame_flush;
  assign frame.run             = frame_run;
  assign frame.abort           = frame_abort;
  assign frame.frame           = frame_num;

  assign dir.req_valid         = dir_req_valid;
  assign dir.req_tx            = dir_req_tx;
  assign dir.req_ty            = dir_req_ty;
  assign dir.req_id            = dir_req_id;
  assign dir.req_seq           = dir_req_seq;
  assign dir.epoch             = dir_epoch;
  assign dir.pin_valid         = dir_pin_valid;
  assign dir.pin_addr          = dir_pin_addr;
  assign dir.pin_seq           = dir_pin_seq;
  assign dir_req_ready         = dir.req_ready;
  assign dir_rsp_valid         = dir.rsp_valid;
  assign dir_rsp_id            = dir.rsp_id;
  assign dir_rsp_addr          = dir.rsp_addr;
  assign dir_rsp_ticket        = dir.rsp_ticket;
  assign dir_rsp_pending       = dir.rsp_pending;
  assign dir_stalled           = dir.stalled;
  assign dir_issued            = dir.issued;

  assign pref.tile_valid       = pref_tile_valid;
  assign pref.tile_tx          = pref_tile_tx;
  assign pref.tile_ty          = pref_tile_ty;
  assign pref_tile_ready       = pref.tile_ready;
  assign pref_tile_drop        = pref.tile_drop;
  assign pref_drop_tx          = pref.drop_tx;
  assign pref_drop_ty          = pref.drop_ty;
  assign pref_drop_seq         = pref.drop_seq;

  assign retire.retired        = retired;
  assign issued                = retire.issued;

  assign fill_req_valid        = fill_req.valid;
  assign fill_req_data         = fill_req.data;
  assign fill_req.ready        = fill_req_ready;

  // Only the tile store reads the store write, so it is tied off here rather
  // than given about 1,900 pins.
  assign fill_done.wr_valid    = '0;
  assign fill_done.wr_slot     = '0;
  assign fill_done.wr_data     = '0;
  assign fill_done.done_valid  = fill_done_valid;
  assign fill_done.done_ticket = fill_done_ticket;
  assign fill_done.done_slot   = fill_done_slot;
  assign fill_done.done_err    = fill_done_err;

  assign dbg.req_valid         = dbg_req_valid;
  assign dbg.req_addr          = dbg_req_addr;
  assign dbg_req_ready         = dbg.req_ready;
  assign dbg_rsp_valid         = dbg.rsp_valid;
  assign dbg_rsp_data          = dbg.rsp_data;

  // ==========================================================================
  // Tag directory
  // ==========================================================================
  pa_tile_dir u_dir (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .frame            (frame),
      .dir              (dir),
      .pref             (pref),
      .retire           (retire),
      .fill_req         (fill_req),
      .fill_done        (fill_done),
      .dbg              (dbg),
      .cnt_lookup       (cnt_lookup),
      .cnt_miss         (cnt_miss),
      .cnt_prefetch_fill(cnt_prefetch_fill),
      .cnt_pf_late      (cnt_pf_late),
      .pf_lead          (pf_lead),
      .busy             (busy)
  );

endmodule
