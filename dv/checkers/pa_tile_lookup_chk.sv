// ============================================================================
// pa_tile_lookup_chk.sv : recent-tile table and record output checks
// ============================================================================

module pa_tile_lookup_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned REF_W   = 4,
    parameter int unsigned REF_MAX = 12
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          discard,
    input logic      [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_valid,
    input logic      [    TILE_X_W-1:0]                  rtt_tx    [CACHE_HALVES][RTT_ENTRIES],
    input logic      [    TILE_Y_W-1:0]                  rtt_ty    [CACHE_HALVES][RTT_ENTRIES],
    input logic      [       REF_W-1:0]                  rtt_refs  [CACHE_HALVES][RTT_ENTRIES],
    input logic                                          rec_valid,
    input logic                                          rec_ready,
    input quad_rec_t                                     rec_data,
    input logic                                          quad_valid,
    input logic                                          quad_ready
);

  // ==========================================================================
  // Table
  // ==========================================================================
  // Each property is reduced over the table first and asserted once per
  // clock, to keep the simulation time down.
  always @(posedge clk) begin
    if (rst_n) begin
      logic over;
      logic duplicate;
      int   half;
      int   first;
      int   second;
      over      = 1'b0;
      duplicate = 1'b0;
      half      = 0;
      first     = 0;
      second    = 0;
      for (int h = 0; h < CACHE_HALVES; h++) begin
        for (int a = 0; a < RTT_ENTRIES; a++) begin
          if (!over && rtt_refs[h][a] > REF_W'(REF_MAX)) begin
            over  = 1'b1;
            half  = h;
            first = a;
          end
        end
      end
      a_refs_bound :
      assert (!over)
      else
        $error(
            "lookup: table entry %0d/%0d has %0d references", half, first, rtt_refs[half][first]
        );

      for (int h = 0; h < CACHE_HALVES; h++) begin
        for (int a = 0; a < RTT_ENTRIES; a++) begin
          for (int b = a + 1; b < RTT_ENTRIES; b++) begin
            if (!duplicate && rtt_valid[h][a] && rtt_valid[h][b] && rtt_tx[h][a] == rtt_tx[h][b]
                && rtt_ty[h][a] == rtt_ty[h][b]) begin
              duplicate = 1'b1;
              half      = h;
              first     = a;
              second    = b;
            end
          end
        end
      end
      a_unique_entry :
      assert (!duplicate)
      else
        $error(
            "lookup: tile (%0d, %0d) in table entries %0d and %0d of half %0d",
            rtt_tx[half][first],
            rtt_ty[half][first],
            first,
            second,
            half
        );
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n || discard)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_data
  ))
  else $error("lookup: record withdrawn or changed before it was taken");

  a_no_quad_in_reset :
  assert property (@(posedge clk) !rst_n |-> !quad_ready)
  else $error("lookup: quad taken in reset");

  a_no_quad_in_discard :
  assert property (@(posedge clk) discard |-> !quad_ready)
  else $error("lookup: quad taken during flush or abort");

  // A record always has a tile unless every footprint is outside the image
  c_record_waits :
  cover property (@(posedge clk) rec_valid && rec_ready && rec_data.wait_ticket);

  c_quad_stalled :
  cover property (@(posedge clk) quad_valid && !quad_ready);

endmodule
