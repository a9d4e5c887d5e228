// ============================================================================
// pa_tile_lookup_flat.sv : flat-port wrapper of the demand lookup for layout
// ============================================================================

module pa_tile_lookup_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and source geometry
    // ========================================================================
    input logic                   frame_flush,
    input logic                   frame_run,
    input logic                   frame_abort,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic [  SRC_DIM_W-1:0] src_width,
    input logic [  SRC_DIM_W-1:0] src_height,
    input logic                   border_mode,

    // ========================================================================
    // Coordinate quads
    // ========================================================================
    input  logic        quad_valid,
    output logic        quad_ready,
    input  quad_coord_t quad_data,

    // ========================================================================
    // Directory lookups and pin write-back
    // ========================================================================
    output logic       [CACHE_HALVES-1:0]               dir_req_valid,
    input  logic       [CACHE_HALVES-1:0]               dir_req_ready,
    output logic       [CACHE_HALVES-1:0][TILE_X_W-1:0] dir_req_tx,
    output logic       [CACHE_HALVES-1:0][TILE_Y_W-1:0] dir_req_ty,
    output rtt_id_t    [CACHE_HALVES-1:0]               dir_req_id,
    output seq_t       [CACHE_HALVES-1:0]               dir_req_seq,
    output stamp_t                                      dir_epoch,
    input  logic       [CACHE_HALVES-1:0]               dir_rsp_valid,
    input  rtt_id_t    [CACHE_HALVES-1:0]               dir_rsp_id,
    input  half_addr_t [CACHE_HALVES-1:0]               dir_rsp_addr,
    input  ticket_t    [CACHE_HALVES-1:0]               dir_rsp_ticket,
    input  logic       [CACHE_HALVES-1:0]               dir_rsp_pending,
    input  logic       [CACHE_HALVES-1:0]               dir_stalled,
    input  ticket_t                                     dir_issued,
    output logic       [CACHE_HALVES-1:0]               dir_pin_valid,
    output half_addr_t [CACHE_HALVES-1:0]               dir_pin_addr,
    output seq_t       [CACHE_HALVES-1:0]               dir_pin_seq,

    // ========================================================================
    // Fill completion
    // ========================================================================
    input logic                fill_done_valid,
    input logic [TICKET_W-1:0] fill_done_ticket,
    input logic [  SLOT_W-1:0] fill_done_slot,
    input logic                fill_done_err,

    // ========================================================================
    // Quad records
    // ========================================================================
    output logic      rec_valid,
    input  logic      rec_ready,
    output quad_rec_t rec_data,

    output logic cnt_lookup_stall,
    output logic busy
);

  pa_frame_if frame ();
  pa_quad_if quad ();
  pa_dir_if dir ();
  pa_fill_done_if fill ();
  pa_rec_if rec ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush      = frame_flush;
  assign frame.run        = frame_run;
  assign frame.abort      = frame_abort;
  assign frame.frame      = frame_num;

  assign quad.valid       = quad_valid;
  assign quad.data        = quad_data;
  assign quad_ready       = quad.ready;

  assign dir_req_valid    = dir.req_valid;
  assign dir_req_tx       = dir.req_tx;
  assign dir_req_ty       = dir.req_ty;
  assign dir_req_id       = dir.req_id;
  assign dir_req_seq      = dir.req_seq;
  assign dir_epoch        = dir.epoch;
  assign dir_pin_valid    = dir.pin_valid;
  assign dir_pin_addr     = dir.pin_addr;
  assign dir_pin_seq      = dir.pin_seq;
  assign dir.req_ready    = dir_req_ready;
  assign dir.rsp_valid    = dir_rsp_valid;
  assign dir.rsp_id       = dir_rsp_id;
  assign dir.rsp_addr     = dir_rsp_addr;
  assign dir.rsp_ticket   = dir_rsp_ticket;
  assign dir.rsp_pending  = dir_rsp_pending;
  assign dir.stalled      = dir_stalled;
  assign dir.issued       = dir_issued;

  // Only the tile store reads the store write, so it is tied off here rather
  // than given about 1,900 pins.
  assign fill.wr_valid    = '0;
  assign fill.wr_slot     = '0;
  assign fill.wr_data     = '0;
  assign fill.done_valid  = fill_done_valid;
  assign fill.done_ticket = fill_done_ticket;
  assign fill.done_slot   = fill_done_slot;
  assign fill.done_err    = fill_done_err;

  assign rec_valid        = rec.valid;
  assign rec_data         = rec.data;
  assign rec.ready        = rec_ready;

  // ==========================================================================
  // Demand lookup
  // ==========================================================================
  pa_tile_lookup u_lookup (
      .clk             (clk_core),
      .rst_n           (rst_core_n),
      .frame           (frame),
      .src_width       (src_width),
      .src_height      (src_height),
      .border_mode     (border_mode),
      .quad_in         (quad),
      .dir             (dir),
      .fill            (fill),
      .rec_out         (rec),
      .cnt_lookup_stall(cnt_lookup_stall),
      .busy            (busy)
  );

endmodule
