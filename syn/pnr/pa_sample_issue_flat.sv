// ============================================================================
// pa_sample_issue_flat.sv : flat-port wrapper of the sampler issue stage
// ============================================================================

module pa_sample_issue_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 8
) (
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and records
    // ========================================================================
    input  logic      frame_flush,
    input  logic      discard,
    input  logic      rec_valid,
    output logic      rec_ready,
    input  quad_rec_t rec_data,
    input  logic      fill_done_valid,

    // ========================================================================
    // Tile store reads
    // ========================================================================
    output logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_bank_en,
    output half_addr_t [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_addr,
    input  logic       [CACHE_HALVES-1:0]                                  store_fill_busy,
    input  logic                                                           store_block,

    // ========================================================================
    // Retire count, credits and head record
    // ========================================================================
    output seq_t                                retired,
    input  ticket_t                             issued,
    input  logic      [                    2:0] in_flight,
    input  logic      [$clog2(OUT_DEPTH+1)-1:0] out_count,
    output ticket_t                             completed,
    output logic                                head_valid,
    output quad_rec_t                           head,
    output logic                                ticket_ok,
    output logic                                conflict,
    output logic                                issue,
    output logic                                cnt_ticket_wait
);

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  pa_sample_issue #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_issue (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .flush      (frame_flush),
      .discard    (discard),
      .rec_valid  (rec_valid),
      .rec_ready  (rec_ready),
      .rec_data   (rec_data),
      .done_valid (fill_done_valid),
      .bank_en    (store_bank_en),
      .bank_addr  (store_addr),
      .fill_busy  (store_fill_busy),
      .block      (store_block),
      .retired    (retired),
      .issued     (issued),
      .in_flight  (in_flight),
      .out_count  (out_count),
      .completed  (completed),
      .head_valid (head_valid),
      .head       (head),
      .ticket_ok  (ticket_ok),
      .conflict   (conflict),
      .issue      (issue),
      .ticket_wait(cnt_ticket_wait)
  );

endmodule
