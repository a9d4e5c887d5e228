// ============================================================================
// pa_decomp_tile.sv : tile register and completion of the decoder
// ============================================================================

module pa_decomp_tile
  import pa_pkg::*;
#(
    localparam int unsigned ROW_W = $clog2(TILE_DIM)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic abort,
    input rgb_t fallback_color,

    // ========================================================================
    // Decode step
    // ========================================================================
    input logic                                        d_go,
    input logic                                        d_last,
    input logic                                        d_single,
    input logic                                        d_raw,
    input logic                                        d_fail,
    input logic                                        d_hdr_fail,
    input logic                                        d_fmt_fail,
    input logic [  SLOT_W-1:0]                         d_slot,
    input logic [   ROW_W-1:0]                         d_row,
    input logic [   PIX_W-1:0]                         d_first,
    input logic [  NUM_CH-1:0][TILE_DIM-1:0][CH_W-1:0] raw_row,
    input logic [TILE_DIM-1:0][  NUM_CH-1:0][CH_W-1:0] bpr_pix,

    // ========================================================================
    // Store write and ticket completion
    // ========================================================================
    output logic                      wr_out_valid,
    output logic       [  SLOT_W-1:0] wr_out_slot,
    output tile_data_t                wr_out_data,
    output logic                      done_out_valid,
    output logic       [TICKET_W-1:0] done_out_ticket,
    output logic       [  SLOT_W-1:0] done_out_slot,
    output logic                      done_out_err,
    output logic                      cnt_hdr_error,
    output logic                      evt_hdr_err
);

  typedef logic [NUM_CH-1:0][TILE_DIM-1:0][CH_W-1:0] row_t;

  rgb_t d_color;
  row_t bpr_row;

  assign d_color = (d_fail || d_fmt_fail) ? fallback_color : rgb_t'(d_first);

  always_comb begin
    for (int col = 0; col < TILE_DIM; col++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        bpr_row[c][col] = bpr_pix[col][c];
      end
    end
  end

  // ==========================================================================
  // Tile register
  // ==========================================================================
  tile_data_t                tile_q;
  logic                      wr_valid;
  logic       [  SLOT_W-1:0] wr_slot;
  logic                      wr_fail;
  logic                      wr_hdr_fail;
  logic                      wr_fmt_fail;
  logic                      done_valid;
  logic       [  SLOT_W-1:0] done_slot;
  logic                      done_fail;
  logic                      done_hdr_fail;
  logic                      done_fmt_fail;
  logic       [TICKET_W-1:0] ticket;

  always_ff @(posedge clk) begin
    if (d_go) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < TILE_DIM; r++) begin
          if (d_single) begin
            for (int col = 0; col < TILE_DIM; col++) begin
              tile_q[c][r][col] <= d_color[c*CH_W+:CH_W];
            end
          end else if (r == int'(d_row)) begin
            tile_q[c][r] <= d_raw ? raw_row[c] : bpr_row[c];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  // The ticket completes one clock after the store write.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      wr_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      wr_valid   <= d_last;
      done_valid <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d_last) begin
      wr_slot     <= d_slot;
      wr_fail     <= d_fail || d_fmt_fail;
      wr_hdr_fail <= d_hdr_fail || (!d_fail && d_fmt_fail);
      wr_fmt_fail <= !d_fail && d_fmt_fail;
    end
    if (wr_valid) begin
      done_slot     <= wr_slot;
      done_fail     <= wr_fail;
      done_hdr_fail <= wr_hdr_fail;
      done_fmt_fail <= wr_fmt_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ticket <= '0;
    end else if (done_valid) begin
      ticket <= ticket + 1'b1;
    end
  end

  assign wr_out_valid    = wr_valid && !abort;
  assign wr_out_slot     = wr_slot;
  assign wr_out_data     = tile_q;
  assign done_out_valid  = done_valid && !abort;
  assign done_out_ticket = ticket;
  assign done_out_slot   = done_slot;
  assign done_out_err    = done_fail;

  assign cnt_hdr_error   = done_out_valid && done_hdr_fail;
  assign evt_hdr_err     = done_out_valid && done_fmt_fail;

endmodule
