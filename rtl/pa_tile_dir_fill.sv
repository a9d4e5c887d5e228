// ============================================================================
// pa_tile_dir_fill.sv : fill-request queues and ticket-order merge
// ============================================================================

// Each half queues its own requests, and the two are merged back into
// strictly consecutive ticket order.
module pa_tile_dir_fill
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter  int unsigned FILL_DEPTH   = 4,
    localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        flush,
    input  logic                                        abort,

    // ========================================================================
    // Allocations of the halves
    // ========================================================================
    input  logic      [CACHE_HALVES-1:0]                alloc,
    input  fill_req_t [CACHE_HALVES-1:0]                alloc_fill,
    output logic      [CACHE_HALVES-1:0]                fill_room,
    output logic      [CACHE_HALVES-1:0][FILL_COUNT_W-1:0] fill_count,

    // ========================================================================
    // Merged requests
    // ========================================================================
    output logic                                        req_valid,
    input  logic                                        req_ready,
    output fill_req_t                                   req_data,
    output logic                                        busy
);

  logic discard;

  assign discard = flush || abort;

  ticket_t                      send_ticket;
  logic      [CACHE_HALVES-1:0] fill_out_valid;
  fill_req_t [CACHE_HALVES-1:0] fill_out_data;
  logic      [CACHE_HALVES-1:0] fill_pop;
  logic      [CACHE_HALVES-1:0] fill_next;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_fill
    pa_fifo #(
        .DEPTH(FILL_DEPTH),
        .WIDTH($bits(fill_req_t))
    ) u_fill (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (discard),
        .in_valid (alloc[h]),
        .in_ready (fill_room[h]),
        .in_data  (alloc_fill[h]),
        .out_valid(fill_out_valid[h]),
        .out_ready(fill_pop[h]),
        .out_data (fill_out_data[h]),
        .count    (fill_count[h])
    );

    assign fill_next[h] = fill_out_valid[h] && (fill_out_data[h].ticket == send_ticket);
    assign fill_pop[h]  = fill_next[h] && req_ready && !discard;
  end

  assign req_valid = rst_n && (|fill_next) && !discard;
  assign req_data  = fill_next[0] ? fill_out_data[0] : fill_out_data[1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      send_ticket <= '0;
    end else if (req_valid && req_ready) begin
      send_ticket <= send_ticket + 1'b1;
    end
  end

  assign busy = |fill_out_valid;

endmodule
