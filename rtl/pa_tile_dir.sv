// ============================================================================
// pa_tile_dir.sv : tag directory, allocation and fill tickets
// ============================================================================

module pa_tile_dir
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           pa_frame_if.unit                      frame,
           pa_dir_if.dir                         dir,
           pa_pref_if.dir                        pref,
           pa_retire_if.dir                      retire,
           pa_fill_req_if.src                    fill_req,
           pa_fill_done_if.cache                 fill_done,
           pa_unit_dbg_if.unit                   dbg,
    output logic                 [CNT_INC_W-1:0] cnt_lookup,
    output logic                 [CNT_INC_W-1:0] cnt_miss,
    output logic                 [CNT_INC_W-1:0] cnt_prefetch_fill,
    output logic                 [CNT_INC_W-1:0] cnt_pf_late,
    input  logic                 [PF_LEAD_W-1:0] pf_lead,
    output logic                                 busy
);

  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);
  localparam int unsigned PrefCountW = $clog2(CACHE_SLOTS + 1);

  logic discard;

  assign discard = frame.flush || frame.abort;

  // ==========================================================================
  // Debug request
  // ==========================================================================
  // A read stays open until its response. A queued read that an abort or
  // flush discards is read again, and while the halves discard their
  // queues a read bypasses them, so a read never waits for the next frame.
  logic                                    dbg_pending;
  logic                                    dbg_queued;
  logic [      SLOT_W-1:0]                 dbg_slot;
  logic [CACHE_HALVES-1:0]                 dbg_push;
  logic [CACHE_HALVES-1:0]                 dbg_rsp;
  logic [CACHE_HALVES-1:0][AXI_DATA_W-1:0] dbg_data;

  assign dbg.req_ready = rst_n && !dbg_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pending <= 1'b0;
      dbg_queued  <= 1'b0;
    end else begin
      if (dbg.req_valid && dbg.req_ready) begin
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
    if (dbg.req_valid && dbg.req_ready) begin
      dbg_slot <= dbg.req_addr[SLOT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg.rsp_valid <= 1'b0;
    end else begin
      dbg.rsp_valid <= |dbg_rsp;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg_rsp[0]) begin
      dbg.rsp_data <= dbg_data[0];
    end else if (dbg_rsp[1]) begin
      dbg.rsp_data <= dbg_data[1];
    end
  end

  // ==========================================================================
  // Tickets
  // ==========================================================================
  // The next two tickets are kept ready, so an allocation only selects one.
  ticket_t                    next_ticket;
  ticket_t                    next_plus_one;
  ticket_t                    next_plus_two;
  logic    [CACHE_HALVES-1:0] alloc;
  ticket_t [CACHE_HALVES-1:0] alloc_ticket;

  assign retire.issued   = next_ticket;
  assign dir.issued      = next_ticket;
  assign alloc_ticket[0] = next_ticket;
  assign alloc_ticket[1] = alloc[0] ? next_plus_one : next_ticket;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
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
  logic [  PrefCountW-1:0] pref_count;
  logic [CACHE_HALVES-1:0] pref_up;
  logic [CACHE_HALVES-1:0] pref_down;
  logic                    pref_room;

  // Until the first demand lookup of a frame no slot is live, so the
  // prefetch of the first lines may take more slots.
  logic                    demand_seen;
  logic [  PrefCountW-1:0] pref_cap;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      demand_seen <= 1'b0;
    end else if ((dir.req_valid & dir.req_ready) != '0) begin
      demand_seen <= 1'b1;
    end
  end

  assign pref_cap  = demand_seen ? PrefCountW'(PF_CAP) : PrefCountW'(PF_CAP_START);
  assign pref_room = pref_count < pref_cap;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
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
  stamp_t                epoch;
  logic   [ OUT_Y_W-1:0] epoch_line;
  logic   [OUT_QX_W-1:0] epoch_qx;
  logic   [   OUT_Y_W:0] pf_line;
  stamp_t                pf_stamp;
  stamp_t                recent_floor;

  assign epoch      = demand_seen ? dir.epoch : '0;
  assign epoch_line = epoch[STAMP_W-1-:OUT_Y_W];
  assign epoch_qx   = epoch[OUT_QX_W-1:0];
  assign pf_line    = (OUT_Y_W + 1)'(epoch_line) + (OUT_Y_W + 1)'(pf_lead);

  always_ff @(posedge clk) begin
    pf_stamp     <= {pf_line[OUT_Y_W] ? {OUT_Y_W{1'b1}} : pf_line[OUT_Y_W-1:0], epoch_qx};
    recent_floor <= (epoch_line == '0) ? '0 : {epoch_line - 1'b1, epoch_qx};
  end

  // ==========================================================================
  // Halves
  // ==========================================================================
  fill_req_t [CACHE_HALVES-1:0] fill_push_data;
  logic      [CACHE_HALVES-1:0] fill_room;
  logic      [CACHE_HALVES-1:0][FillCountW-1:0] fill_count;
  logic      [CACHE_HALVES-1:0] queue_busy;
  logic      [CACHE_HALVES-1:0] ev_lookup;
  logic      [CACHE_HALVES-1:0] ev_miss;
  logic      [CACHE_HALVES-1:0] ev_pref_fill;
  logic      [CACHE_HALVES-1:0] ev_pf_late;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    pa_tile_dir_half #(
        .HALF      (h),
        .FILL_DEPTH(FillDepth)
    ) u_half (
        .clk                (clk),
        .rst_n              (rst_n),
        .frame              (frame),
        .fill_done          (fill_done),
        .req_valid          (dir.req_valid[h]),
        .req_ready          (dir.req_ready[h]),
        .req_tx             (dir.req_tx[h]),
        .req_ty             (dir.req_ty[h]),
        .req_id             (dir.req_id[h]),
        .req_seq            (dir.req_seq[h]),
        .rsp_valid          (dir.rsp_valid[h]),
        .rsp_id             (dir.rsp_id[h]),
        .rsp_addr           (dir.rsp_addr[h]),
        .rsp_ticket         (dir.rsp_ticket[h]),
        .rsp_pending        (dir.rsp_pending[h]),
        .stalled            (dir.stalled[h]),
        .writeback_valid    (dir.pin_valid[h]),
        .writeback_addr     (dir.pin_addr[h]),
        .writeback_seq      (dir.pin_seq[h]),
        .pref_valid         (pref.tile_valid[h]),
        .pref_ready         (pref.tile_ready[h]),
        .pref_tx            (pref.tile_tx[h]),
        .pref_ty            (pref.tile_ty[h]),
        .drop_valid         (pref.tile_drop[h]),
        .drop_tx            (pref.drop_tx[h]),
        .drop_ty            (pref.drop_ty[h]),
        .drop_seq           (pref.drop_seq[h]),
        .dbg_slot           (dbg_slot),
        .dbg_pending        (dbg_pending),
        .dbg_queued         (dbg_queued),
        .dbg_push           (dbg_push[h]),
        .dbg_rsp            (dbg_rsp[h]),
        .dbg_data           (dbg_data[h]),
        .epoch              (epoch),
        .pf_stamp           (pf_stamp),
        .recent_floor       (recent_floor),
        .retired            (retire.retired),
        .pref_room          (pref_room),
        .pref_up            (pref_up[h]),
        .pref_down          (pref_down[h]),
        .alloc_ticket       (alloc_ticket[h]),
        .alloc              (alloc[h]),
        .alloc_fill         (fill_push_data[h]),
        .fill_room          (fill_room[h]),
        .fill_count         (fill_count[h]),
        .event_lookup       (ev_lookup[h]),
        .event_miss         (ev_miss[h]),
        .event_prefetch_fill(ev_pref_fill[h]),
        .event_pf_late      (ev_pf_late[h]),
        .busy               (queue_busy[h])
    );
  end

  // ==========================================================================
  // Fill requests
  // ==========================================================================
  // Each half queues its own requests, and the two are merged back into
  // strictly consecutive ticket order.
  logic fill_busy;

  pa_tile_dir_fill #(
      .FILL_DEPTH(FillDepth)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (frame.flush),
      .abort     (frame.abort),
      .alloc     (alloc),
      .alloc_fill(fill_push_data),
      .fill_room (fill_room),
      .fill_count(fill_count),
      .req_valid (fill_req.valid),
      .req_ready (fill_req.ready),
      .req_data  (fill_req.data),
      .busy      (fill_busy)
  );

  // ==========================================================================
  // Counter events
  // ==========================================================================
  assign cnt_lookup        = CNT_INC_W'(ev_lookup[0]) + CNT_INC_W'(ev_lookup[1]);
  assign cnt_miss          = CNT_INC_W'(ev_miss[0]) + CNT_INC_W'(ev_miss[1]);
  assign cnt_prefetch_fill = CNT_INC_W'(ev_pref_fill[0]) + CNT_INC_W'(ev_pref_fill[1]);
  assign cnt_pf_late       = CNT_INC_W'(ev_pf_late[0]) + CNT_INC_W'(ev_pf_late[1]);

  assign busy              = (|queue_busy) || fill_busy;

endmodule
