// ============================================================================
// pa_tile_rtt.sv : recent-tile table of both directory halves
// ============================================================================

module pa_tile_rtt
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned REF_W = 5
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           flush,
    input  logic                                           discard,
    input  logic                                           done_valid,
    input  ticket_t                                        issued,
    input  logic       [CACHE_HALVES-1:0]                  allocate,
    input  rtt_id_t    [CACHE_HALVES-1:0]                  victim,
    input  logic       [CACHE_HALVES-1:0][   TILE_X_W-1:0] req_tx,
    input  logic       [CACHE_HALVES-1:0][   TILE_Y_W-1:0] req_ty,
    input  seq_t       [CACHE_HALVES-1:0]                  miss_seq,
    input  logic       [CACHE_HALVES-1:0]                  drain,
    input  rtt_id_t    [CACHE_HALVES-1:0]                  drain_idx,
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] push_mask,
    input  logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] pop_mask,
    input  seq_t                                           pop_seq,
    input  logic       [CACHE_HALVES-1:0]                  rsp_valid,
    input  rtt_id_t    [CACHE_HALVES-1:0]                  rsp_id,
    input  half_addr_t [CACHE_HALVES-1:0]                  rsp_addr,
    input  ticket_t    [CACHE_HALVES-1:0]                  rsp_ticket,
    input  logic       [CACHE_HALVES-1:0]                  rsp_pending,
    output ticket_t                                        completed,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_valid,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_ready,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_pending,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_recent,
    output logic       [    TILE_X_W-1:0]                  rtt_tx     [CACHE_HALVES][RTT_ENTRIES],
    output logic       [    TILE_Y_W-1:0]                  rtt_ty     [CACHE_HALVES][RTT_ENTRIES],
    output half_addr_t                                     rtt_addr   [CACHE_HALVES][RTT_ENTRIES],
    output ticket_t                                        rtt_ticket [CACHE_HALVES][RTT_ENTRIES],
    output seq_t                                           rtt_seq    [CACHE_HALVES][RTT_ENTRIES],
    output logic       [       REF_W-1:0]                  rtt_refs   [CACHE_HALVES][RTT_ENTRIES]
);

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
  // Table update
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_table
    for (genvar e = 0; e < RTT_ENTRIES; e++) begin : g_entry
      logic take;
      logic answer;
      logic leave;

      assign take   = allocate[h] && (victim[h] == rtt_id_t'(e));
      assign answer = rsp_valid[h] && (rsp_id[h] == rtt_id_t'(e));
      assign leave  = drain[h] && (drain_idx[h] == rtt_id_t'(e));

      always_ff @(posedge clk) begin
        if (!rst_n || discard) begin
          rtt_valid[h][e]   <= 1'b0;
          rtt_ready[h][e]   <= 1'b0;
          rtt_pending[h][e] <= 1'b0;
          rtt_recent[h][e]  <= 1'b0;
          rtt_refs[h][e]    <= '0;
        end else begin
          if (take) begin
            rtt_valid[h][e]   <= 1'b1;
            rtt_ready[h][e]   <= 1'b0;
            rtt_pending[h][e] <= 1'b0;
          end else if (leave) begin
            rtt_valid[h][e] <= 1'b0;
          end else if (answer) begin
            rtt_ready[h][e] <= 1'b1;
            rtt_pending[h][e] <= rsp_pending[h] && ticket_in_flight(
                rsp_ticket[h], completed, issued
            );
          end else if (rtt_pending[h][e] && !ticket_in_flight(
                  rtt_ticket[h][e], completed, issued
              )) begin
            rtt_pending[h][e] <= 1'b0;
          end

          if (take || push_mask[h][e] || pop_mask[h][e]) begin
            rtt_recent[h][e] <= 1'b1;
          end else if (&(rtt_recent[h] | ~rtt_valid[h])) begin
            rtt_recent[h][e] <= 1'b0;
          end

          rtt_refs[h][e] <= rtt_refs[h][e] + REF_W'(push_mask[h][e]) - REF_W'(pop_mask[h][e]);
        end
      end

      always_ff @(posedge clk) begin
        if (take) begin
          rtt_tx[h][e]  <= req_tx[h];
          rtt_ty[h][e]  <= req_ty[h];
          rtt_seq[h][e] <= miss_seq[h];
        end else if (pop_mask[h][e]) begin
          rtt_seq[h][e] <= pop_seq;
        end
        if (answer) begin
          rtt_addr[h][e]   <= rsp_addr[h];
          rtt_ticket[h][e] <= rsp_ticket[h];
        end
      end
    end
  end

endmodule
