// ============================================================================
// pa_tile_dir_ctl.sv : directory tickets, prefetch cap, debug and events
// ============================================================================

module pa_tile_dir_ctl
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 abort,
    input logic [PF_LEAD_W-1:0] pf_lead,

    // ========================================================================
    // Debug reads
    // ========================================================================
    input  logic                                    dbg_req_valid,
    output logic                                    dbg_req_ready,
    input  logic [      SLOT_W-1:0]                 dbg_req_slot,
    output logic                                    dbg_rsp_valid,
    output logic [  AXI_DATA_W-1:0]                 dbg_rsp_data,
    output logic [      SLOT_W-1:0]                 dbg_slot,
    output logic                                    dbg_pending,
    output logic                                    dbg_queued,
    input  logic [CACHE_HALVES-1:0]                 dbg_push,
    input  logic [CACHE_HALVES-1:0]                 dbg_rsp,
    input  logic [CACHE_HALVES-1:0][AXI_DATA_W-1:0] dbg_data,

    // ========================================================================
    // Demand lookups and touch positions
    // ========================================================================
    input  logic   [CACHE_HALVES-1:0] lookup_valid,
    input  logic   [CACHE_HALVES-1:0] lookup_ready,
    input  stamp_t                    lookup_epoch,
    output stamp_t                    epoch,
    output stamp_t                    pf_stamp,
    output stamp_t                    recent_floor,

    // ========================================================================
    // Tickets
    // ========================================================================
    input  logic    [CACHE_HALVES-1:0] alloc,
    output ticket_t [CACHE_HALVES-1:0] alloc_ticket,
    output ticket_t                    issued,

    // ========================================================================
    // Prefetched-unreferenced count
    // ========================================================================
    input  logic [CACHE_HALVES-1:0] pref_up,
    input  logic [CACHE_HALVES-1:0] pref_down,
    output logic                    pref_room,

    // ========================================================================
    // Events and status
    // ========================================================================
    input  logic [CACHE_HALVES-1:0] event_lookup,
    input  logic [CACHE_HALVES-1:0] event_miss,
    input  logic [CACHE_HALVES-1:0] event_prefetch_fill,
    input  logic [CACHE_HALVES-1:0] event_pf_late,
    input  logic [CACHE_HALVES-1:0] half_busy,
    input  logic                    fill_busy,
    output logic [   CNT_INC_W-1:0] cnt_lookup,
    output logic [   CNT_INC_W-1:0] cnt_miss,
    output logic [   CNT_INC_W-1:0] cnt_prefetch_fill,
    output logic [   CNT_INC_W-1:0] cnt_pf_late,
    output logic                    busy
);

  localparam int unsigned PrefCountW = $clog2(CACHE_SLOTS + 1);

  logic discard;

  assign discard = flush || abort;

  // ==========================================================================
  // Debug request
  // ==========================================================================
  // A read stays open until its response. A queued read that an abort or
  // flush discards is read again, and while the halves discard their
  // queues a read bypasses them, so a read never waits for the next frame.
  assign dbg_req_ready = rst_n && !dbg_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pending <= 1'b0;
      dbg_queued  <= 1'b0;
    end else begin
      if (dbg_req_valid && dbg_req_ready) begin
        dbg_pending <= 1'b1;
      end else if (|dbg_rsp) begin
        dbg_pending <= 1'b0;
      end
      if ((|dbg_rsp) || discard) begin
        dbg_queued <= 1'b0;
      end else if (|dbg_push) begin
        dbg_queued <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dbg_req_valid && dbg_req_ready) begin
      dbg_slot <= dbg_req_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_rsp_valid <= 1'b0;
    end else begin
      dbg_rsp_valid <= |dbg_rsp;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg_rsp[0]) begin
      dbg_rsp_data <= dbg_data[0];
    end else if (dbg_rsp[1]) begin
      dbg_rsp_data <= dbg_data[1];
    end
  end

  // ==========================================================================
  // Tickets
  // ==========================================================================
  // The next two tickets are kept ready, so an allocation only selects one.
  ticket_t next_ticket;
  ticket_t next_plus_one;
  ticket_t next_plus_two;

  assign issued          = next_ticket;
  assign alloc_ticket[0] = next_ticket;
  assign alloc_ticket[1] = alloc[0] ? next_plus_one : next_ticket;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      next_ticket   <= '0;
      next_plus_one <= ticket_t'(1);
      next_plus_two <= ticket_t'(2);
    end else if (alloc[0] && alloc[1]) begin
      next_ticket   <= next_plus_two;
      next_plus_one <= next_plus_two + ticket_t'(1);
      next_plus_two <= next_plus_two + ticket_t'(2);
    end else if (alloc[0] || alloc[1]) begin
      next_ticket   <= next_plus_one;
      next_plus_one <= next_plus_two;
      next_plus_two <= next_plus_two + ticket_t'(1);
    end
  end

  // ==========================================================================
  // Prefetched-unreferenced count
  // ==========================================================================
  logic [PrefCountW-1:0] pref_count;
  logic [PrefCountW-1:0] pref_cap;

  // Until the first demand lookup of a frame no slot is live, so the
  // prefetch of the first lines may take more slots.
  logic                  demand_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      demand_seen <= 1'b0;
    end else if ((lookup_valid & lookup_ready) != '0) begin
      demand_seen <= 1'b1;
    end
  end

  assign pref_cap  = demand_seen ? PrefCountW'(PF_CAP) : PrefCountW'(PF_CAP_START);
  assign pref_room = pref_count < pref_cap;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pref_count <= '0;
    end else begin
      pref_count <= pref_count
          + PrefCountW'(pref_up[0]) + PrefCountW'(pref_up[1])
          - PrefCountW'(pref_down[0]) - PrefCountW'(pref_down[1]);
    end
  end

  // ==========================================================================
  // Touch positions
  // ==========================================================================
  // Touches are raster positions, so a tile that demand passed in this line
  // without using it is older than one it used at a later column of the line
  // before. Demand is about PREFETCH.LEAD lines behind the prefetch walk, so
  // a prefetch touches its slot that many lines later. Its tile then does not
  // age before demand reaches it, and it ages normally if demand never does.
  // Until the first demand lookup of a frame the lookup still shows the last
  // quad of the frame before, so position 0 is taken instead.
  logic [ OUT_Y_W-1:0] epoch_line;
  logic [OUT_QX_W-1:0] epoch_qx;
  logic [   OUT_Y_W:0] pf_line;

  assign epoch      = demand_seen ? lookup_epoch : '0;
  assign epoch_line = epoch[STAMP_W-1-:OUT_Y_W];
  assign epoch_qx   = epoch[OUT_QX_W-1:0];
  assign pf_line    = (OUT_Y_W + 1)'(epoch_line) + (OUT_Y_W + 1)'(pf_lead);

  always_ff @(posedge clk) begin
    pf_stamp     <= {pf_line[OUT_Y_W] ? {OUT_Y_W{1'b1}} : pf_line[OUT_Y_W-1:0], epoch_qx};
    recent_floor <= (epoch_line == '0) ? '0 : {epoch_line - 1'b1, epoch_qx};
  end

  // ==========================================================================
  // Counter events
  // ==========================================================================
  assign cnt_lookup = CNT_INC_W'(event_lookup[0]) + CNT_INC_W'(event_lookup[1]);
  assign cnt_miss = CNT_INC_W'(event_miss[0]) + CNT_INC_W'(event_miss[1]);
  assign cnt_prefetch_fill = CNT_INC_W'(event_prefetch_fill[0]) + CNT_INC_W'(event_prefetch_fill[1]);
  assign cnt_pf_late = CNT_INC_W'(event_pf_late[0]) + CNT_INC_W'(event_pf_late[1]);

  assign busy = (|half_busy) || fill_busy;

endmodule
