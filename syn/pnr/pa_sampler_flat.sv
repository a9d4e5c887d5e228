// ============================================================================
// pa_sampler_flat.sv : flat-port wrapper of the bilinear sampler for layout
// ============================================================================

module pa_sampler_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and colors
    // ========================================================================
    input logic                   frame_flush,
    input logic                   frame_run,
    input logic                   frame_abort,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input rgb_t                   border_color,
    input rgb_t                   fallback_color,

    // ========================================================================
    // Quad records
    // ========================================================================
    input  logic      rec_valid,
    output logic      rec_ready,
    input  quad_rec_t rec_data,

    // ========================================================================
    // Fill completion
    // ========================================================================
    input logic                fill_done_valid,
    input logic [TICKET_W-1:0] fill_done_ticket,
    input logic [  SLOT_W-1:0] fill_done_slot,
    input logic                fill_done_err,

    // ========================================================================
    // Tile store reads
    // ========================================================================
    output logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_bank_en,
    output half_addr_t [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_addr,
    input  bank_word_t [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_rdata,
    input  logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_rerr,
    input  logic       [CACHE_HALVES-1:0]                                  store_fill_busy,
    input  logic                                                           store_block,

    // ========================================================================
    // Retire count and sampled quads
    // ========================================================================
    output logic       [QUAD_SEQ_W-1:0] retired,
    input  logic       [  TICKET_W-1:0] issued,
    output logic                        samp_valid,
    input  logic                        samp_ready,
    output samp_quad_t                  samp_data,

    output logic cnt_ticket_wait,
    output logic busy
);

  pa_frame_if frame ();
  pa_rec_if rec ();
  pa_fill_done_if fill ();
  pa_store_rd_if store ();
  pa_retire_if retire ();
  pa_pix_if samples ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush      = frame_flush;
  assign frame.run        = frame_run;
  assign frame.abort      = frame_abort;
  assign frame.frame      = frame_num;

  assign rec.valid        = rec_valid;
  assign rec.data         = rec_data;
  assign rec_ready        = rec.ready;

  // Only the tile store reads the store write, so it is tied off here rather
  // than given about 1,900 pins.
  assign fill.wr_valid    = '0;
  assign fill.wr_slot     = '0;
  assign fill.wr_data     = '0;
  assign fill.done_valid  = fill_done_valid;
  assign fill.done_ticket = fill_done_ticket;
  assign fill.done_slot   = fill_done_slot;
  assign fill.done_err    = fill_done_err;

  assign store_bank_en    = store.bank_en;
  assign store_addr       = store.addr;
  assign store.rdata      = store_rdata;
  assign store.rerr       = store_rerr;
  assign store.fill_busy  = store_fill_busy;
  assign store.block      = store_block;

  assign retired          = retire.retired;
  assign retire.issued    = issued;

  assign samp_valid       = samples.valid;
  assign samp_data        = samples.data;
  assign samples.ready    = samp_ready;

  // ==========================================================================
  // Sampler
  // ==========================================================================
  pa_sampler u_sampler (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .frame          (frame),
      .border_color   (border_color),
      .fallback_color (fallback_color),
      .rec_in         (rec),
      .fill           (fill),
      .store          (store),
      .retire         (retire),
      .pix_out        (samples),
      .cnt_ticket_wait(cnt_ticket_wait),
      .busy           (busy)
  );

endmodule
