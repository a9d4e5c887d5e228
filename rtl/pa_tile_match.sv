// ============================================================================
// pa_tile_match.sv : recent-tile table match of one part
// ============================================================================

module pa_tile_match
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  tile_req_t [     NUM_CH-1:0][1:0] reqs,
    input  logic      [RTT_ENTRIES-1:0]      valid,
    input  logic      [   TILE_X_W-1:0]      tx      [RTT_ENTRIES],
    input  logic      [   TILE_Y_W-1:0]      ty      [RTT_ENTRIES],
    output logic      [RTT_ENTRIES-1:0]      used,
    output logic                             any_miss,
    output logic                             one_miss,
    output tile_req_t                        miss,
    output logic      [     NUM_CH-1:0][1:0] hit,
    output rtt_id_t   [     NUM_CH-1:0][1:0] idx
);

  // ==========================================================================
  // Hits and the last miss
  // ==========================================================================
  always_comb begin
    used     = '0;
    any_miss = 1'b0;
    miss     = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      for (int r = 1; r >= 0; r--) begin
        tile_req_t req;
        req       = reqs[c][r];
        hit[c][r] = 1'b0;
        idx[c][r] = '0;
        for (int e = 0; e < RTT_ENTRIES; e++) begin
          if (valid[e] && (tx[e] == req.tx) && (ty[e] == req.ty)) begin
            hit[c][r] = 1'b1;
            idx[c][r] = rtt_id_t'(e);
          end
        end
        if (req.need && hit[c][r]) begin
          used[idx[c][r]] = 1'b1;
        end
        if (req.need && !hit[c][r]) begin
          any_miss = 1'b1;
          miss     = req;
        end
      end
    end
  end

  // ==========================================================================
  // Single distinct miss
  // ==========================================================================
  // A part missing one distinct tile completes as that tile is issued
  always_comb begin
    one_miss = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < 2; r++) begin
        tile_req_t req;
        req = reqs[c][r];
        if (req.need && !hit[c][r] && ((req.tx != miss.tx) || (req.ty != miss.ty))) begin
          one_miss = 1'b0;
        end
      end
    end
  end

endmodule
