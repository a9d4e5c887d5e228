// ============================================================================
// pa_sample_window.sv : texel window of one channel from the store
// ============================================================================

module pa_sample_window
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   issue,
    input  win_t                                                   head_win,
    input  logic                                                   read_valid,
    input  bank_word_t [CACHE_HALVES-1:0][ROW_PAIRS-1:0]           rdata,
    input  logic       [CACHE_HALVES-1:0][ROW_PAIRS-1:0]           rerr,
    output logic       [    WIN_ROWS-1:0][ WIN_COLS-1:0][CH_W-1:0] window,
    output logic       [    WIN_ROWS-1:0][ WIN_COLS-1:0]           window_err
);

  localparam int unsigned RowTexW = TILE_DIM * CH_W;

  // ==========================================================================
  // Read stage
  // ==========================================================================
  // Only the phases and the column parity are read past this stage
  // verilator lint_off UNUSEDSIGNAL
  win_t read_win;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (issue) begin
      read_win <= head_win;
    end
  end

  // ==========================================================================
  // Window assembly
  // ==========================================================================
  logic [WIN_ROWS-1:0][WIN_COLS-1:0][CH_W-1:0] window_d;
  logic [WIN_ROWS-1:0][WIN_COLS-1:0]           window_err_d;

  always_comb begin
    for (int k = 0; k < WIN_ROWS; k++) begin
      logic [PHASE_W-1:0] local_row;
      logic [RP_W-1:0] pair;
      logic [1:0][RowTexW-1:0] half_row;
      logic [1:0] half_err;
      logic [2*TILE_DIM-1:0][CH_W-1:0] joined;
      logic [2*TILE_DIM-1:0] joined_err;
      local_row = read_win.row_phase + PHASE_W'(k);
      pair = local_row[RP_W:1];
      for (int h = 0; h < CACHE_HALVES; h++) begin
        half_row[h] = rdata[h][pair][local_row[0]*RowTexW+:RowTexW];
        half_err[h] = rerr[h][pair];
      end
      joined = {half_row[!read_win.col_parity], half_row[read_win.col_parity]};
      joined_err = {
        {TILE_DIM{half_err[!read_win.col_parity]}}, {TILE_DIM{half_err[read_win.col_parity]}}
      };
      for (int j = 0; j < WIN_COLS; j++) begin
        window_d[k][j]     = joined[(PHASE_W+1)'(read_win.col_phase)+(PHASE_W+1)'(j)];
        window_err_d[k][j] = joined_err[(PHASE_W+1)'(read_win.col_phase)+(PHASE_W+1)'(j)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      window     <= window_d;
      window_err <= window_err_d;
    end
  end

endmodule
