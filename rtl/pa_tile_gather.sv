// ============================================================================
// pa_tile_gather.sv : waiting records and gather of their table entries
// ============================================================================

module pa_tile_gather
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned WAIT_DEPTH = 12,
    parameter int unsigned QUAD_TILES = 12
) (
    input logic clk,
    input logic rst_n,
    input logic discard,
    input logic pass_fork,
    input seq_t pass_seq,
    input quad_rec_t pass_rec,
    output logic wait_in_ready,
    output logic wait_valid,
    output seq_t wait_seq,
    input logic [CACHE_HALVES-1:0] result_valid,
    input logic [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_need,
    input rtt_id_t [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] result_idx,
    input logic [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_ready,
    input logic [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_pending,
    input half_addr_t rtt_addr[CACHE_HALVES][RTT_ENTRIES],
    input ticket_t rtt_ticket[CACHE_HALVES][RTT_ENTRIES],
    input ticket_t completed,
    input ticket_t issued,
    input logic build_ready,
    output logic gather_pop,
    output logic [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] pop_mask,
    output quad_rec_t gather_rec,
    output logic [QUAD_TILES-1:0] gather_pending,
    output ticket_t [QUAD_TILES-1:0] gather_ticket,
    output ticket_t [QUAD_TILES-1:0] gather_distance
);

  localparam int unsigned WaitCountW = $clog2(WAIT_DEPTH + 1);

  // A pass is forked into one part per half, which meet again in order
  // at the record gather.
  typedef struct packed {
    seq_t      seq;
    quad_rec_t rec;
  } wait_t;

  // ==========================================================================
  // Waiting records
  // ==========================================================================
  wait_t                  wait_tail;
  wait_t                  wait_head;
  logic  [WaitCountW-1:0] unused_wait_count;

  assign wait_tail.seq = pass_seq;
  assign wait_tail.rec = pass_rec;

  pa_fifo #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH($bits(wait_t))
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (pass_fork),
      .in_ready (wait_in_ready),
      .in_data  (wait_tail),
      .out_valid(wait_valid),
      .out_ready(gather_pop),
      .out_data (wait_head),
      .count    (unused_wait_count)
  );

  assign wait_seq = wait_head.seq;

  // ==========================================================================
  // Record gather
  // ==========================================================================
  logic head_ready;

  always_comb begin
    head_ready = wait_valid && (&result_valid);
    gather_rec = wait_head.rec;
    for (int h = 0; h < CACHE_HALVES; h++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic column;
        column = (wait_head.rec.win[c].col_parity != 1'(h));
        for (int r = 0; r < 2; r++) begin
          rtt_id_t e;
          int unsigned k;
          e = result_idx[h][c][r];
          k = (h * NUM_CH + c) * 2 + r;
          gather_rec.win[c].addr[r][column] = rtt_addr[h][e];
          gather_pending[k] = 1'b0;
          gather_ticket[k] = rtt_ticket[h][e];
          gather_distance[k] = rtt_ticket[h][e] - completed;
          if (result_need[h][c][r]) begin
            if (!rtt_ready[h][e]) begin
              head_ready = 1'b0;
            end
            gather_pending[k] = rtt_pending[h][e] &&
                ticket_in_flight(rtt_ticket[h][e], completed, issued);
          end
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < CACHE_HALVES; h++) begin
      pop_mask[h] = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < 2; r++) begin
          if (gather_pop && result_need[h][c][r]) begin
            pop_mask[h][result_idx[h][c][r]] = 1'b1;
          end
        end
      end
    end
  end

  assign gather_pop = head_ready && !discard && build_ready;

endmodule
