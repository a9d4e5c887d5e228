// ============================================================================
// pa_sampler.sv : window assembly and bilinear filtering of quads
// ============================================================================

module pa_sampler
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           pa_frame_if.unit       frame,
    input  rgb_t                  border_color,
    input  rgb_t                  fallback_color,
           pa_rec_if.dst          rec_in,
           pa_fill_done_if.cache  fill,
           pa_store_rd_if.sampler store,
           pa_retire_if.sampler   retire,
           pa_pix_if.src          pix_out,
    output logic                  cnt_ticket_wait,
    output logic                  busy
);

  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned FilterDepth = 3;

  logic discard;

  assign discard = frame.flush || frame.abort;

  // ==========================================================================
  // Head record and bank reads
  // ==========================================================================
  quad_rec_t                 head;
  logic                      head_valid;
  logic                      issue;
  logic      [          2:0] in_flight;
  logic      [OutCountW-1:0] out_count;

  // The checkers and the testbench read these at this level
  // verilator lint_off UNUSEDSIGNAL
  ticket_t                   completed;
  logic                      ticket_ok;
  logic                      conflict;
  // verilator lint_on UNUSEDSIGNAL

  pa_sample_issue #(
      .OUT_DEPTH(OutDepth)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (frame.flush),
      .discard    (discard),
      .rec_valid  (rec_in.valid),
      .rec_ready  (rec_in.ready),
      .rec_data   (rec_in.data),
      .done_valid (fill.done_valid),
      .bank_en    (store.bank_en),
      .bank_addr  (store.addr),
      .fill_busy  (store.fill_busy),
      .block      (store.block),
      .retired    (retire.retired),
      .issued     (retire.issued),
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

  // ==========================================================================
  // Window assembly
  // ==========================================================================
  logic read_valid;
  logic [NUM_CH-1:0][WIN_ROWS-1:0][WIN_COLS-1:0][CH_W-1:0] window;
  logic [NUM_CH-1:0][WIN_ROWS-1:0][WIN_COLS-1:0] window_err;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_window
    pa_sample_window u_window (
        .clk       (clk),
        .issue     (issue),
        .head_win  (head.win[c]),
        .read_valid(read_valid),
        .rdata     (store.rdata[c]),
        .rerr      (store.rerr[c]),
        .window    (window[c]),
        .window_err(window_err[c])
    );
  end

  // ==========================================================================
  // Filter lanes
  // ==========================================================================
  logic [QUAD_PIX-1:0][NUM_CH-1:0] lane_err;
  sch_t [QUAD_PIX-1:0][NUM_CH-1:0] filtered;

  for (genvar p = 0; p < QUAD_PIX; p++) begin : g_pix
    for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
      logic [3:0][CH_W-1:0] taps;
      logic [SUBPIX_W-1:0] fx;
      logic [SUBPIX_W-1:0] fy;

      pa_sample_taps u_taps (
          .clk       (clk),
          .issue     (issue),
          .head_tap  (head.tap[p][c]),
          .read_valid(read_valid),
          .window    (window[c]),
          .window_err(window_err[c]),
          .border    (border_color[c*CH_W+:CH_W]),
          .fallback  (fallback_color[c*CH_W+:CH_W]),
          .texel     (taps),
          .err       (lane_err[p][c]),
          .fx        (fx),
          .fy        (fy)
      );

      pa_bilinear u_filter (
          .clk  (clk),
          .texel(taps),
          .fx   (fx),
          .fy   (fy),
          .value(filtered[p][c])
      );
    end
  end

  // ==========================================================================
  // Quad merge and output buffer
  // ==========================================================================
  pa_sample_merge #(
      .OUT_DEPTH   (OutDepth),
      .FILTER_DEPTH(FilterDepth)
  ) u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .discard     (discard),
      .issue       (issue),
      .head        (head),
      .border_color(border_color),
      .lane_err    (lane_err),
      .filtered    (filtered),
      .read_valid  (read_valid),
      .in_flight   (in_flight),
      .out_count   (out_count),
      .pix_valid   (pix_out.valid),
      .pix_ready   (pix_out.ready),
      .pix_data    (pix_out.data)
  );

  assign busy = head_valid || (in_flight != '0) || (out_count != '0);

endmodule
