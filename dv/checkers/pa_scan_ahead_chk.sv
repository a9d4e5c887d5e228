// ============================================================================
// pa_scan_ahead_chk.sv : prefetch lead, cap, request and retry checks
// ============================================================================

module pa_scan_ahead_chk
  import pa_pkg::*;
#(
    parameter int unsigned PROBE_W     = pa_pkg::PROBE_W,
    parameter int unsigned COUNT_W     = 11,
    parameter int unsigned RETRY_DEPTH = 4,
    parameter int unsigned SENT_DEPTH  = 8,
    parameter int unsigned FILL_W      = $clog2(RETRY_DEPTH + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    flush,
    input logic                                    run,
    input logic                                    abort,
    input logic [    OUT_QX_W-1:0]                 hact,
    input logic [   PF_LEAD_W-1:0]                 lead,
    input logic                                    issue_probe,
    input logic [     OUT_Y_W-1:0]                 walk_y,
    input logic [     PROBE_W-1:0]                 walk_k,
    input logic                                    demand_fire,
    input logic [     OUT_Y_W-1:0]                 demand_line,
    input logic [    OUT_QX_W-1:0]                 demand_qx,
    input logic [CACHE_HALVES-1:0]                 tile_valid,
    input logic [CACHE_HALVES-1:0]                 tile_ready,
    input logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] tile_tx,
    input logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] tile_ty,
    input logic [CACHE_HALVES-1:0]                 tile_drop,
    input logic [CACHE_HALVES-1:0][  TILE_X_W-1:0] drop_tx,
    input logic [CACHE_HALVES-1:0][  TILE_Y_W-1:0] drop_ty,
    input logic [CACHE_HALVES-1:0][QUAD_SEQ_W-1:0] drop_seq,
    input logic [CACHE_HALVES-1:0]                 offer_retry,
    input logic [CACHE_HALVES-1:0][   OUT_Y_W-1:0] offer_y,
    input logic [CACHE_HALVES-1:0][   PROBE_W-1:0] offer_k,
    input logic [CACHE_HALVES-1:0][    FILL_W-1:0] retry_fill,
    input logic                                    walk_moved,
    input logic [  QUAD_SEQ_W-1:0]                 retired,
    input logic                                    hdr_valid,
    input logic                                    hdr_ready,
    input logic [    TILE_X_W-1:0]                 hdr_tx,
    input logic [    TILE_Y_W-1:0]                 hdr_ty,
    input logic [     COUNT_W-1:0]                 pf_count,
    input logic                                    demand_seen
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
        tile_valid[h] && !tile_ready[h] |=> flush || abort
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
      hdr_valid && !hdr_ready |=> flush || abort
      || (hdr_valid && $stable(
      hdr_tx
  ) && $stable(
      hdr_ty
  )))
  else $error("pa_scan_ahead: header request changed before it was taken");

  // Requests left at the end of a frame stay offered until taken, so only
  // an abort withdraws them. No new probe starts outside a running frame.
  a_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |-> tile_valid == '0 && !hdr_valid)
  else $error("pa_scan_ahead: request while the frame is aborted");

  a_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n) abort || !run |-> !issue_probe)
  else $error("pa_scan_ahead: probe issued while the frame is stopped");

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

  // ==========================================================================
  // Retries
  // ==========================================================================
  // The retry buffer of each half is modelled clock by clock from its rules,
  // and the port must show exactly the retry that the model moves to it. A
  // tile can own several entries in a walk, one for each of its dropped walk
  // lookups, and an entry can leave unoffered when it is lost or demand
  // reaches its probe, so entries are never looked up by tile.
  typedef struct {
    int     tx;
    int     ty;
    longint offset;
    bit     retry;
    int     epoch;
  } sent_t;

  typedef struct {
    int     tx;
    int     ty;
    longint offset;
    longint pin;
  } entry_t;

  sent_t  sent              [CACHE_HALVES] [$];
  entry_t buffer            [CACHE_HALVES] [$];
  entry_t port              [CACHE_HALVES];
  bit     port_on           [CACHE_HALVES];
  bit     report_valid      [CACHE_HALVES];
  int     report_tx         [CACHE_HALVES];
  int     report_ty         [CACHE_HALVES];
  longint report_pin        [CACHE_HALVES];
  int     walk_takes        [CACHE_HALVES] [int];
  int     retry_takes       [CACHE_HALVES] [int];
  bit     retry_waiting     [CACHE_HALVES];
  int     epoch;
  longint retired_1;
  bit     reset_seen = 1'b0;

  function automatic int tile_key(int tx, int ty);
    return ty * (2 ** TILE_X_W) + tx;
  endfunction

  function automatic longint probe_offset(int y, int k);
    return longint'(y) * line_pixels + longint'(k) * 8;
  endfunction

  always_ff @(posedge clk) begin
    retired_1 <= longint'(retired);
    if (!rst_n) reset_seen <= 1'b1;
    if (!rst_n || flush || abort) begin
      for (int h = 0; h < CACHE_HALVES; h++) begin
        sent[h].delete();
        buffer[h].delete();
        walk_takes[h].delete();
        retry_takes[h].delete();
        port_on[h]      = 1'b0;
        report_valid[h] = 1'b0;
        retry_waiting[h] <= 1'b0;
      end
      epoch <= epoch + 1;
    end else begin
      for (int h = 0; h < CACHE_HALVES; h++) begin
        int     tx;
        int     ty;
        int     key;
        longint offset;
        bit     accept;
        bit     port_free;
        int     found;
        sent_t  matched;
        bit     load;
        entry_t loaded;
        entry_t kept      [$];

        tx     = int'(tile_tx[h]);
        ty     = int'(tile_ty[h]);
        key    = tile_key(tx, ty);
        offset = probe_offset(int'(offer_y[h]), int'(offer_k[h]));
        accept = tile_valid[h] && tile_ready[h];

        // Port and fill against the model, which starts at the first reset
        a_retry_count :
        assert (!reset_seen || int'(retry_fill[h]) == buffer[h].size())
        else
          $error(
              "pa_scan_ahead: %0d entries in the retry buffer of half %0d, the rules give %0d",
              retry_fill[h],
              h,
              buffer[h].size()
          );
        a_retry_port :
        assert (!reset_seen || offer_retry[h] == port_on[h])
        else
          $error(
              "pa_scan_ahead: retry on the port of half %0d is %0d, the rules give %0d",
              h,
              offer_retry[h],
              port_on[h]
          );
        if (reset_seen && offer_retry[h] && port_on[h]) begin
          a_retry_probe :
          assert (tx == port[h].tx && ty == port[h].ty && offset == port[h].offset)
          else
            $error(
                "pa_scan_ahead: retry of tile (%0d, %0d) at probe offset %0d, the rules give (%0d, %0d) at %0d",
                tx,
                ty,
                offset,
                port[h].tx,
                port[h].ty,
                port[h].offset
            );
        end

        // At most one retry for each walk lookup
        if (offer_retry[h] && !retry_waiting[h]) begin
          retry_takes[h][key] = retry_takes[h].exists(key) ? retry_takes[h][key] + 1 : 1;
          a_retry_once :
          assert (walk_takes[h].exists(key) && retry_takes[h][key] <= walk_takes[h][key])
          else
            $error(
                "pa_scan_ahead: tile (%0d, %0d) retried more often than the walk requested it",
                tx,
                ty
            );
        end
        retry_waiting[h] <= offer_retry[h] && !accept;

        // Report of the last clock, oldest lookup first
        found = -1;
        if (report_valid[h]) begin
          foreach (sent[h][e]) begin
            if (found < 0 && sent[h][e].tx == report_tx[h] && sent[h][e].ty == report_ty[h]) begin
              found = e;
            end
          end
        end
        if (found >= 0) begin
          matched = sent[h][found];
          for (int e = 0; e <= found; e++) void'(sent[h].pop_front());
        end

        // Reached entries leave, the oldest due one takes a free port
        port_free = !tile_valid[h] || accept;
        load = 1'b0;
        kept.delete();
        foreach (buffer[h][e]) begin
          if (buffer[h][e].offset > demand_pos) begin
            if (!load && run && !walk_moved && port_free && retired_1 > buffer[h][e].pin) begin
              load   = 1'b1;
              loaded = buffer[h][e];
            end else begin
              kept.push_back(buffer[h][e]);
            end
          end
        end

        // Report joins behind the rest
        if (found >= 0 && !matched.retry && matched.epoch == epoch && !walk_moved
            && matched.offset > demand_pos) begin
          if (kept.size() == RETRY_DEPTH) void'(kept.pop_front());
          kept.push_back('{report_tx[h], report_ty[h], matched.offset, report_pin[h]});
        end

        // Lookups of this clock
        if (accept) begin
          sent[h].push_back('{tx, ty, port_on[h] ? port[h].offset : offset, port_on[h], epoch});
          if (sent[h].size() > SENT_DEPTH) void'(sent[h].pop_front());
          if (!port_on[h]) begin
            walk_takes[h][key] = walk_takes[h].exists(key) ? walk_takes[h][key] + 1 : 1;
          end
        end

        if (walk_moved) begin
          kept.delete();
          walk_takes[h].delete();
          retry_takes[h].delete();
        end
        buffer[h] = kept;

        if (load) begin
          port_on[h] = 1'b1;
          port[h]    = loaded;
        end else if (accept) begin
          port_on[h] = 1'b0;
        end

        report_valid[h] = tile_drop[h];
        report_tx[h]    = int'(drop_tx[h]);
        report_ty[h]    = int'(drop_ty[h]);
        report_pin[h]   = longint'(drop_seq[h]);
      end
      if (walk_moved) epoch <= epoch + 1;
    end
  end

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_retry
    a_retry_fill :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(retry_fill[h]) <= RETRY_DEPTH)
    else $error("pa_scan_ahead: %0d entries in the retry buffer of half %0d", retry_fill[h], h);

    a_retry_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        tile_valid[h] && offer_retry[h] && !tile_ready[h] |=> flush || abort
        || (tile_valid[h] && offer_retry[h] && $stable(
        tile_tx[h]
    ) && $stable(
        tile_ty[h]
    ) && $stable(
        offer_y[h]
    ) && $stable(
        offer_k[h]
    )))
    else $error("pa_scan_ahead: retry of half %0d changed before it was taken", h);

    a_retry_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush || abort || walk_moved |=> !offer_retry[h] || $past(
        offer_retry[h]
    ))
    else $error("pa_scan_ahead: retry of half %0d put on the port after a clear", h);

    c_retry :
    cover property (@(posedge clk) disable iff (!rst_n)
        tile_valid[h] && tile_ready[h] && offer_retry[h]);

    c_retry_full :
    cover property (@(posedge clk) disable iff (!rst_n) 32'(retry_fill[h]) == RETRY_DEPTH);
  end

endmodule
