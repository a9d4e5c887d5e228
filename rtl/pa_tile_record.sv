// ============================================================================
// pa_tile_record.sv : newest ticket and output of quad records
// ============================================================================

module pa_tile_record
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned QUAD_TILES = 12
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       discard,
    input  logic                       gather_pop,
    input  quad_rec_t                  gather_rec,
    input  logic      [QUAD_TILES-1:0] gather_pending,
    input  ticket_t   [QUAD_TILES-1:0] gather_ticket,
    input  ticket_t   [QUAD_TILES-1:0] gather_distance,
    output logic                       build_ready,
    output logic                       build_valid,
    output logic                       out_valid,
    output logic                       rec_valid,
    input  logic                       rec_ready,
    output quad_rec_t                  rec_data
);

  localparam int unsigned TreeWidth = 16;

  // ==========================================================================
  // Build stage
  // ==========================================================================
  quad_rec_t                  build_rec;
  logic      [QUAD_TILES-1:0] build_pending;
  ticket_t   [QUAD_TILES-1:0] build_ticket;
  ticket_t   [QUAD_TILES-1:0] build_distance;

  assign build_ready = !build_valid || !out_valid || rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      build_valid <= 1'b0;
    end else if (build_ready) begin
      build_valid <= gather_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_pop) begin
      build_rec      <= gather_rec;
      build_pending  <= gather_pending;
      build_ticket   <= gather_ticket;
      build_distance <= gather_distance;
    end
  end

  // ==========================================================================
  // Newest ticket
  // ==========================================================================
  quad_rec_t newest_rec;

  // Tickets in flight lie within half the ticket range of the completed
  // count, so the newest one has the largest distance from it.
  always_comb begin
    logic    [TreeWidth-1:0] tree_any;
    ticket_t [TreeWidth-1:0] tree_distance;
    ticket_t [TreeWidth-1:0] tree_ticket;
    for (int k = 0; k < TreeWidth; k++) begin
      if (k < QUAD_TILES) begin
        tree_any[k]      = build_pending[k];
        tree_distance[k] = build_distance[k];
        tree_ticket[k]   = build_ticket[k];
      end else begin
        tree_any[k]      = 1'b0;
        tree_distance[k] = '0;
        tree_ticket[k]   = '0;
      end
    end
    for (int width = TreeWidth / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        logic take_right;
        take_right = tree_any[2*k+1]
            && (!tree_any[2*k] || (tree_distance[2*k+1] > tree_distance[2*k]));
        tree_any[k] = tree_any[2*k] || tree_any[2*k+1];
        tree_distance[k] = take_right ? tree_distance[2*k+1] : tree_distance[2*k];
        tree_ticket[k] = take_right ? tree_ticket[2*k+1] : tree_ticket[2*k];
      end
    end
    newest_rec             = build_rec;
    newest_rec.wait_ticket = tree_any[0];
    newest_rec.ticket      = tree_ticket[0];
  end

  // ==========================================================================
  // Record output
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      out_valid <= 1'b0;
    end else if (!out_valid || rec_ready) begin
      out_valid <= build_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (build_valid && (!out_valid || rec_ready)) begin
      rec_data <= newest_rec;
    end
  end

  assign rec_valid = rst_n && out_valid && !discard;

endmodule
