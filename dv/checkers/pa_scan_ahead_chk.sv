// ============================================================================
// pa_scan_ahead_chk.sv : prefetch lead, cap and request checks
// ============================================================================

module pa_scan_ahead_chk
  import pa_pkg::*;
#(
    parameter int unsigned PROBE_W = 9,
    parameter int unsigned COUNT_W = 11
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input logic                                  run,
    input logic                                  abort,
    input logic [    OUT_QX_W-1:0]               hact,
    input logic [   PF_LEAD_W-1:0]               lead,
    input logic                                  issue_probe,
    input logic [     OUT_Y_W-1:0]               walk_y,
    input logic [     PROBE_W-1:0]               walk_k,
    input logic                                  demand_fire,
    input logic [     OUT_Y_W-1:0]               demand_line,
    input logic [    OUT_QX_W-1:0]               demand_qx,
    input logic [CACHE_HALVES-1:0]               tile_valid,
    input logic [CACHE_HALVES-1:0]               tile_ready,
    input logic [CACHE_HALVES-1:0][TILE_X_W-1:0] tile_tx,
    input logic [CACHE_HALVES-1:0][TILE_Y_W-1:0] tile_ty,
    input logic [CACHE_HALVES-1:0]               tile_drop,
    input logic [CACHE_HALVES-1:0][TILE_X_W-1:0] drop_tx,
    input logic                                  hdr_valid,
    input logic                                  hdr_ready,
    input logic [    TILE_X_W-1:0]               hdr_tx,
    input logic [    TILE_Y_W-1:0]               hdr_ty,
    input logic [     COUNT_W-1:0]               pf_count,
    input logic                                  demand_seen
);

  localparam int unsigned SecColW = TILE_X_W - $clog2(HDR_BLOCK_COLS);
  localparam int unsigned SecRowW = TILE_Y_W - $clog2(HDR_BLOCK_ROWS);
  localparam int unsigned SecCols = 2 ** SecColW;
  localparam int unsigned SecRows = 2 ** SecRowW;

  // ==========================================================================
  // Lead
  // ==========================================================================
  // Positions as pixel offsets, from an independent copy of the demand
  // position
  longint demand_pos;
  longint walk_pos;
  longint line_pixels;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      demand_pos <= 0;
    end else if (demand_fire) begin
      demand_pos <= longint'(demand_line) * longint'(hact) * 4 + longint'(demand_qx) * 4 + 4;
    end
  end

  assign line_pixels = longint'(hact) * 4;
  assign walk_pos    = longint'(walk_y) * line_pixels + longint'(walk_k) * 8;

  a_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_probe |-> walk_pos < demand_pos + longint'(lead) * line_pixels)
  else $error("pa_scan_ahead: probe at %0d beyond the lead of demand %0d", walk_pos, demand_pos);

  a_lead_zero :
  assert property (@(posedge clk) disable iff (!rst_n) issue_probe |-> lead != '0)
  else $error("pa_scan_ahead: probe walked with a lead of 0");

  // ==========================================================================
  // Cap
  // ==========================================================================
  // The cap is PF_CAP_START until the frame's first demand lookup and
  // PF_CAP after it.
  int cap;
  bit demand_since_flush;

  assign cap = demand_seen ? PF_CAP : PF_CAP_START;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      demand_since_flush <= 1'b0;
    end else if (demand_fire) begin
      demand_since_flush <= 1'b1;
    end
  end

  a_demand_seen :
  assert property (@(posedge clk) disable iff (!rst_n) demand_seen |-> demand_since_flush)
  else $error("pa_scan_ahead: start cap left before any demand quad reached the cache");

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        tile_valid[h] && tile_ready[h] |-> int'(pf_count) < cap)
    else $error("pa_scan_ahead: prefetch of half %0d taken at the cap (%0d)", h, pf_count);

    a_tile_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        tile_valid[h] && !tile_ready[h] |=> flush || abort || !run
        || (tile_valid[h] && $stable(
        tile_tx[h]
    ) && $stable(
        tile_ty[h]
    )))
    else $error("pa_scan_ahead: tile request of half %0d changed before it was taken", h);
  end

  a_cap_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pf_count) <= PF_CAP_START + CACHE_HALVES)
  else $error("pa_scan_ahead: %0d prefetched slots, above the cap", pf_count);

  // ==========================================================================
  // Handshakes and stop
  // ==========================================================================
  a_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid && !hdr_ready |=> flush || abort || !run
      || (hdr_valid && $stable(
      hdr_tx
  ) && $stable(
      hdr_ty
  )))
  else $error("pa_scan_ahead: header request changed before it was taken");

  a_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort || !run |-> tile_valid == '0 && !hdr_valid && !issue_probe)
  else $error("pa_scan_ahead: request while the frame is stopped");

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> tile_valid == '0 && !hdr_valid && walk_y == '0 && walk_k == '0)
  else $error("pa_scan_ahead: flush left the walk or a request in place");

  // ==========================================================================
  // Header sector ahead of its tiles
  // ==========================================================================
  bit sector_sent[SecCols][SecRows];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int c = 0; c < SecCols; c++) begin
        for (int r = 0; r < SecRows; r++) begin
          sector_sent[c][r] <= 1'b0;
        end
      end
    end else if (hdr_valid && hdr_ready) begin
      sector_sent[SecColW'(hdr_tx>>$clog2(HDR_BLOCK_COLS))][
          SecRowW'(hdr_ty>>$clog2(HDR_BLOCK_ROWS))] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int h = 0; h < CACHE_HALVES; h++) begin
        if (tile_valid[h] && tile_ready[h]) begin
          a_hdr_first :
          assert (sector_sent[SecColW'(tile_tx[h]>>$clog2(
              HDR_BLOCK_COLS
          ))][SecRowW'(tile_ty[h]>>$clog2(
              HDR_BLOCK_ROWS
          ))])
          else
            $error(
                "pa_scan_ahead: tile (%0d, %0d) requested before its header sector",
                tile_tx[h],
                tile_ty[h]
            );
          a_half :
          assert (tile_tx[h][0] == 1'(h))
          else $error("pa_scan_ahead: tile column %0d offered to half %0d", tile_tx[h], h);
        end
      end
    end
  end

  // ==========================================================================
  // Drop reports
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_drop
    a_drop_half :
    assert property (@(posedge clk) disable iff (!rst_n) tile_drop[h] |-> drop_tx[h][0] == 1'(h))
    else $error("pa_scan_ahead: drop of tile column %0d reported by half %0d", drop_tx[h], h);

    c_drop :
    cover property (@(posedge clk) disable iff (!rst_n) tile_drop[h] && run);
  end

  c_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) tile_valid != '0 && int'(pf_count) >= cap);

endmodule
