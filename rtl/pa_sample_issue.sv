// ============================================================================
// pa_sample_issue.sv : head record, ticket wait and bank reads
// ============================================================================

module pa_sample_issue
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 8
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  logic                                                                  flush,
    input  logic                                                                  discard,
    input  logic                                                                  rec_valid,
    output logic                                                                  rec_ready,
    input  quad_rec_t                                                             rec_data,
    input  logic                                                                  done_valid,
    output logic       [             NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_en,
    output half_addr_t [             NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_addr,
    input  logic       [       CACHE_HALVES-1:0]                                  fill_busy,
    input  logic                                                                  block,
    output seq_t                                                                  retired,
    input  ticket_t                                                               issued,
    input  logic       [                    2:0]                                  in_flight,
    input  logic       [$clog2(OUT_DEPTH+1)-1:0]                                  out_count,
    output ticket_t                                                               completed,
    output logic                                                                  head_valid,
    output quad_rec_t                                                             head,
    output logic                                                                  ticket_ok,
    output logic                                                                  conflict,
    output logic                                                                  issue,
    output logic                                                                  ticket_wait
);

  localparam int unsigned OutCountW = $clog2(OUT_DEPTH + 1);

  typedef logic [NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_mask_t;
  typedef half_addr_t [NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_addr_t;

  // ==========================================================================
  // Ticket completion
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      completed <= '0;
    end else if (done_valid) begin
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
  bank_mask_t head_mask;
  bank_addr_t head_addr;
  bank_mask_t next_mask;
  bank_addr_t next_addr;
  logic       credit_ok;

  always_comb begin
    plan_banks(rec_data.win, next_mask, next_addr);
  end

  assign ticket_ok = !head.wait_ticket || !ticket_in_flight(head.ticket, completed, issued);

  always_comb begin
    conflict = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int h = 0; h < CACHE_HALVES; h++) begin
        conflict = conflict || (fill_busy[h] && (head_mask[c][h] != '0));
      end
    end
  end

  assign credit_ok = (OutCountW'(in_flight) + out_count) < OutCountW'(OUT_DEPTH);
  assign issue = head_valid && !discard && ticket_ok && !conflict && !block && credit_ok;
  assign rec_ready = rst_n && !discard && (!head_valid || issue);

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      head_valid <= 1'b0;
    end else if (rec_ready) begin
      head_valid <= rec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_ready && rec_valid) begin
      head      <= rec_data;
      head_mask <= next_mask;
      head_addr <= next_addr;
    end
  end

  assign bank_en     = issue ? head_mask : '0;
  assign bank_addr   = head_addr;

  assign ticket_wait = head_valid && !discard && !ticket_ok;

  // ==========================================================================
  // Retire
  // ==========================================================================
  // The store words are captured in the clock after the read, so a quad
  // releases its pins as its last record is issued.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      retired <= '0;
    end else if (issue && head.last) begin
      retired <= retired + 1'b1;
    end
  end

endmodule
