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
  localparam int unsigned RowTexW = TILE_DIM * CH_W;

  typedef logic [NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_mask_t;
  typedef half_addr_t [NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_addr_t;

  // Record fields that travel with the data
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [OUT_Y_W-1:0]     line;
    logic [OUT_QX_W-1:0]    qx;
    logic                   sof;
    logic                   eol;
    logic [QUAD_PIX-1:0]    oor;
    logic [QUAD_PIX-1:0]    mask;
    logic                   last;
  } tag_info_t;

  logic discard;

  assign discard = frame.flush || frame.abort;

  // ==========================================================================
  // Ticket completion
  // ==========================================================================
  ticket_t completed;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      completed <= '0;
    end else if (fill.done_valid) begin
      completed <= completed + 1'b1;
    end
  end

  // ==========================================================================
  // Bank plan of a record
  // ==========================================================================
  function automatic void plan_banks(input win_t [NUM_CH-1:0] win, output bank_mask_t mask,
                                     output bank_addr_t addr);
    for (int c = 0; c < NUM_CH; c++) begin
      logic [RP_W-1:0] first_pair;
      logic [1:0] pair_count;
      first_pair = win[c].row_phase[PHASE_W-1:1];
      pair_count = win[c].row_phase[0] ? 2'd3 : 2'd2;
      for (int h = 0; h < CACHE_HALVES; h++) begin
        logic column;
        column = (win[c].col_parity != 1'(h));
        for (int p = 0; p < ROW_PAIRS; p++) begin
          logic [RP_W-1:0] step;
          logic row;
          step = RP_W'(p) - first_pair;
          row = RP_W'(p) < first_pair;
          mask[c][h][p] = (step < pair_count) && win[c].need[row][column];
          addr[c][h][p] = win[c].addr[row][column];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Head record
  // ==========================================================================
  quad_rec_t                  head;
  logic                       head_valid;
  bank_mask_t                 head_mask;
  bank_addr_t                 head_addr;
  bank_mask_t                 next_mask;
  bank_addr_t                 next_addr;
  logic                       ticket_ok;
  logic                       conflict;
  logic                       credit_ok;
  logic                       issue;
  logic       [          2:0] in_flight;
  logic       [OutCountW-1:0] out_count;

  always_comb begin
    plan_banks(rec_in.data.win, next_mask, next_addr);
  end

  assign ticket_ok = !head.wait_ticket || !ticket_in_flight(head.ticket, completed, retire.issued);

  always_comb begin
    conflict = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int h = 0; h < CACHE_HALVES; h++) begin
        conflict = conflict || (store.fill_busy[h] && (head_mask[c][h] != '0));
      end
    end
  end

  assign credit_ok = (OutCountW'(in_flight) + out_count) < OutCountW'(OutDepth);
  assign issue = head_valid && !discard && ticket_ok && !conflict && !store.block && credit_ok;
  assign rec_in.ready = rst_n && !discard && (!head_valid || issue);

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      head_valid <= 1'b0;
    end else if (rec_in.ready) begin
      head_valid <= rec_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_in.ready && rec_in.valid) begin
      head      <= rec_in.data;
      head_mask <= next_mask;
      head_addr <= next_addr;
    end
  end

  assign store.bank_en = issue ? head_mask : '0;
  assign store.addr    = head_addr;

  assign cnt_ticket_wait = head_valid && !discard && !ticket_ok;

  // ==========================================================================
  // Retire
  // ==========================================================================
  // The store words are captured in the clock after the read, so a quad
  // releases its pins as its last record is issued.
  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      retire.retired <= '0;
    end else if (issue && head.last) begin
      retire.retired <= retire.retired + 1'b1;
    end
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================
  logic                                 read_valid;
  tag_info_t                            read_info;
  win_t      [  NUM_CH-1:0]             read_win;
  tap_t      [QUAD_PIX-1:0][NUM_CH-1:0] read_tap;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_info <= '{
          frame: head.frame,
          line: head.line,
          qx: head.qx,
          sof: head.sof,
          eol: head.eol,
          oor: head.oor,
          mask: head.mask,
          last: head.last
      };
      read_win <= head.win;
      read_tap <= head.tap;
    end
  end

  // ==========================================================================
  // Window assembly
  // ==========================================================================
  logic      [  NUM_CH-1:0][WIN_ROWS-1:0][WIN_COLS-1:0][CH_W-1:0] window;
  logic      [  NUM_CH-1:0][WIN_ROWS-1:0][WIN_COLS-1:0]           window_err;
  logic                                                           win_valid;
  tag_info_t                                                      win_info;
  tap_t      [QUAD_PIX-1:0][  NUM_CH-1:0]                         win_tap;
  logic      [  NUM_CH-1:0][WIN_ROWS-1:0][WIN_COLS-1:0][CH_W-1:0] window_q;
  logic      [  NUM_CH-1:0][WIN_ROWS-1:0][WIN_COLS-1:0]           window_err_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < WIN_ROWS; k++) begin
        logic [PHASE_W-1:0] local_row;
        logic [RP_W-1:0] pair;
        logic [1:0][RowTexW-1:0] half_row;
        logic [1:0] half_err;
        logic [2*TILE_DIM-1:0][CH_W-1:0] joined;
        logic [2*TILE_DIM-1:0] joined_err;
        local_row = read_win[c].row_phase + PHASE_W'(k);
        pair = local_row[RP_W:1];
        for (int h = 0; h < CACHE_HALVES; h++) begin
          half_row[h] = store.rdata[c][h][pair][local_row[0]*RowTexW+:RowTexW];
          half_err[h] = store.rerr[c][h][pair];
        end
        joined = {half_row[!read_win[c].col_parity], half_row[read_win[c].col_parity]};
        joined_err = {
          {TILE_DIM{half_err[!read_win[c].col_parity]}},
          {TILE_DIM{half_err[read_win[c].col_parity]}}
        };
        for (int j = 0; j < WIN_COLS; j++) begin
          window[c][k][j]     = joined[(PHASE_W+1)'(read_win[c].col_phase)+(PHASE_W+1)'(j)];
          window_err[c][k][j] = joined_err[(PHASE_W+1)'(read_win[c].col_phase)+(PHASE_W+1)'(j)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      win_valid <= 1'b0;
    end else begin
      win_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      window_q     <= window;
      window_err_q <= window_err;
      win_info     <= read_info;
      win_tap      <= read_tap;
    end
  end

  // ==========================================================================
  // Tap selection
  // ==========================================================================
  logic [QUAD_PIX-1:0][NUM_CH-1:0][3:0][CH_W-1:0] taps;
  logic [QUAD_PIX-1:0]                            tap_err;

  always_comb begin
    for (int p = 0; p < QUAD_PIX; p++) begin
      tap_err[p] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int t = 0; t < 4; t++) begin
          logic [WIN_ROW_W-1:0] row;
          logic [WIN_COL_W-1:0] col;
          row = win_tap[p][c].row + WIN_ROW_W'(t[1] && win_tap[p][c].row_step);
          col = win_tap[p][c].col + WIN_COL_W'(t[0] && win_tap[p][c].col_step);
          if (win_tap[p][c].outside[t]) begin
            taps[p][c][t] = border_color[c*CH_W+:CH_W];
          end else if (window_err_q[c][row][col]) begin
            taps[p][c][t] = fallback_color[c*CH_W+:CH_W];
            tap_err[p] = 1'b1;
          end else begin
            taps[p][c][t] = window_q[c][row][col];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Filters
  // ==========================================================================
  localparam int unsigned FilterDepth = 3;

  logic      [FilterDepth-1:0]               filt_valid;
  tag_info_t [FilterDepth-1:0]               filt_info;
  logic      [FilterDepth-1:0][QUAD_PIX-1:0] filt_err;
  sch_t      [   QUAD_PIX-1:0][  NUM_CH-1:0] filtered;

  for (genvar p = 0; p < QUAD_PIX; p++) begin : g_pix
    for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
      pa_bilinear u_filter (
          .clk  (clk),
          .texel(taps[p][c]),
          .fx   (win_tap[p][c].fx),
          .fy   (win_tap[p][c].fy),
          .value(filtered[p][c])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      filt_valid <= '0;
    end else begin
      filt_valid <= {filt_valid[FilterDepth-2:0], win_valid};
    end
  end

  always_ff @(posedge clk) begin
    filt_info[0] <= win_info;
    filt_err[0]  <= tap_err & ~win_info.oor;
    for (int s = 1; s < FilterDepth; s++) begin
      filt_info[s] <= filt_info[s-1];
      filt_err[s]  <= filt_err[s-1];
    end
  end

  // ==========================================================================
  // Quad merge
  // ==========================================================================
  tag_info_t                             done_info;
  logic                                  done_valid;
  samp_quad_t                            merged;
  sch_t       [QUAD_PIX-1:0][NUM_CH-1:0] held_pix;
  logic       [QUAD_PIX-1:0]             held_err;

  assign done_valid = filt_valid[FilterDepth-1];
  assign done_info  = filt_info[FilterDepth-1];

  always_comb begin
    merged.frame = done_info.frame;
    merged.line  = done_info.line;
    merged.qx    = done_info.qx;
    merged.sof   = done_info.sof;
    merged.eol   = done_info.eol;
    for (int p = 0; p < QUAD_PIX; p++) begin
      if (done_info.oor[p]) begin
        merged.err[p] = 1'b0;
        for (int c = 0; c < NUM_CH; c++) begin
          merged.pix[p][c] = {border_color[c*CH_W+:CH_W], FRAC_OUT_W'(0)};
        end
      end else if (done_info.mask[p]) begin
        merged.err[p] = filt_err[FilterDepth-1][p];
        merged.pix[p] = filtered[p];
      end else begin
        merged.err[p] = held_err[p];
        merged.pix[p] = held_pix[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      held_pix <= merged.pix;
      held_err <= merged.err;
    end
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  logic out_valid;
  logic out_push;
  logic unused_out_room;

  assign out_push = done_valid && done_info.last;

  always_comb begin
    in_flight = 3'(read_valid) + 3'(win_valid);
    for (int s = 0; s < FilterDepth; s++) begin
      in_flight = in_flight + 3'(filt_valid[s]);
    end
  end

  pa_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(samp_quad_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (out_push),
      .in_ready (unused_out_room),
      .in_data  (merged),
      .out_valid(out_valid),
      .out_ready(pix_out.ready),
      .out_data (pix_out.data),
      .count    (out_count)
  );

  assign pix_out.valid = rst_n && out_valid && !discard;

  assign busy = head_valid || (in_flight != '0) || (out_count != '0);

endmodule
