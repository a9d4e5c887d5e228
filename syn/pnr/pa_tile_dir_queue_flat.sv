// ============================================================================
// pa_tile_dir_queue_flat.sv : flat-port wrapper of the request queue of one
// directory half
// ============================================================================

module pa_tile_dir_queue_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
  import pa_tile_dir_pkg::*;
#(
    localparam int unsigned FILL_DEPTH   = 4,
    localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1)
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic flush,
    input logic abort,
    input logic run,

    // ========================================================================
    // Demand lookup, prefetch and debug read
    // ========================================================================
    input  logic                    req_valid,
    output logic                    req_ready,
    input  logic [    TILE_X_W-1:0] req_tx,
    input  logic [    TILE_Y_W-1:0] req_ty,
    input  rtt_id_t                 req_id,
    input  seq_t                    req_seq,
    input  logic                    pref_valid,
    output logic                    pref_ready,
    input  logic [    TILE_X_W-1:0] pref_tx,
    input  logic [    TILE_Y_W-1:0] pref_ty,
    input  logic                    pref_room,
    input  logic [FILL_COUNT_W-1:0] fill_count,
    input  logic [      SLOT_W-1:0] dbg_slot,
    input  logic                    dbg_pending,
    input  logic                    dbg_queued,
    output logic                    dbg_push,
    output logic                    dbg_direct_read,
    output logic                    dbg_direct_write,
    output logic                    busy,

    // ========================================================================
    // Select, read and write stages
    // ========================================================================
    output set_t     s_set,
    output logic     s_load,
    input  set_t     r_set,
    output logic     r_valid,
    output dir_req_t r_req,
    output tag_t     r_tag,
    output logic     r_hold,
    input  logic     w_done,
    input  logic     w_replay,
    input  logic     do_alloc,
    input  set_t     w_set,
    input  tag_t     w_tag
);

  // ==========================================================================
  // Request queue
  // ==========================================================================
  // The halves differ only in the slot bit that HALF sets, so one of them
  // stands for the pair. The request of the select stage and the direct
  // debug read are read by the testbenches only.
  pa_tile_dir_queue #(
      .HALF      (0),
      .FILL_DEPTH(FILL_DEPTH)
  ) u_queue (
      .clk             (clk_core),
      .rst_n           (rst_core_n),
      .flush           (flush),
      .abort           (abort),
      .run             (run),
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
      .dbg_direct      (),
      .dbg_direct_read (dbg_direct_read),
      .dbg_direct_write(dbg_direct_write),
      .busy            (busy),
      .s_req           (),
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

endmodule
