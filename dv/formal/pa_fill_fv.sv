// ============================================================================
// pa_fill_fv.sv : formal harness for tile reads through the fill ring
// ============================================================================

module pa_fill_fv
  import pa_pkg::*;
#(
    parameter int unsigned ENTRIES = 3
) (
    input logic                              clk,
    input logic                              fill_valid,
    input logic [                       1:0] fill_slot,
    input logic                              lk_ready,
    input logic                              res_valid,
    input logic [       $clog2(ENTRIES)-1:0] res_entry,
    input logic                              res_err,
    input logic                              tile_valid,
    input logic [       $clog2(ENTRIES)-1:0] tile_entry,
    input logic [$clog2(MAX_TILE_BEATS)-1:0] tile_len,
    input logic                              hdr_valid,
    input logic                              head_pop,
    input logic                              arready,
    input logic                              rvalid,
    input logic [              AXI_ID_W-1:0] rid,
    input logic [                       1:0] rresp
);

  localparam int unsigned EntryW = $clog2(ENTRIES);
  localparam int unsigned BeatW = $clog2(MAX_TILE_BEATS);
  localparam int unsigned Ids = ENTRIES + 1;
  localparam logic [AXI_ID_W-1:0] HdrId = AXI_ID_W'(HDR_ID_BASE);

  typedef logic [EntryW-1:0] entry_t;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic [1:0] boot = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) begin
      boot <= boot + 1'b1;
    end
  end

  assign rst_n = boot == 2'd2;

  // ==========================================================================
  // AXI subordinate
  // ==========================================================================
  // Each read in flight returns its beats in order, with rlast on the last,
  // interleaved with the other IDs in any pattern and with any response.
  // The tile IDs are the ring entries, and one header ID is in use.
  pa_axi_if axi ();

  logic [Ids-1:0]            sub_open;
  logic [Ids-1:0][BeatW-1:0] sub_left;
  logic [Ids-1:0]            r_pick;
  logic [Ids-1:0]            ar_pick;

  function automatic logic [Ids-1:0] id_select(input logic [AXI_ID_W-1:0] id);
    logic [Ids-1:0] select;
    select = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      select[i] = id == AXI_ID_W'(TILE_ID_BASE + i);
    end
    select[ENTRIES] = id == HdrId;
    return select;
  endfunction

  assign ar_pick = id_select(axi.arid);
  assign r_pick  = id_select(rid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sub_open <= '0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (axi.rvalid && axi.rready && r_pick[i]) begin
          sub_left[i] <= sub_left[i] - 1'b1;
          if (sub_left[i] == '0) begin
            sub_open[i] <= 1'b0;
          end
        end
        if (axi.arvalid && axi.arready && ar_pick[i]) begin
          sub_open[i] <= 1'b1;
          sub_left[i] <= BeatW'(axi.arlen);
        end
      end
    end
  end

  always_comb begin
    assume (!rvalid || (r_pick & sub_open) != '0);
  end

  assign axi.arready = arready;
  assign axi.rvalid = rvalid && rst_n;
  assign axi.rid = rid;
  assign axi.rdata = '0;
  assign axi.rresp = rresp;
  assign axi.rlast   = (r_pick & sub_open) != '0 &&
                       sub_left[(r_pick[ENTRIES]) ? ENTRIES : int'(entry_t'(rid))] == '0;

  // ==========================================================================
  // Directory
  // ==========================================================================
  // Fill requests carry consecutive tickets. No abort or flush is applied.
  pa_fill_req_if fill_req ();
  pa_frame_if frame ();

  logic [TICKET_W-1:0] ticket;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ticket <= '0;
    end else if (fill_req.valid && fill_req.ready) begin
      ticket <= ticket + 1'b1;
    end
  end

  assign fill_req.valid       = fill_valid;
  assign fill_req.data        = '0;
  assign fill_req.data.slot   = SLOT_W'(fill_slot);
  assign fill_req.data.ticket = ticket;

  // ==========================================================================
  // Header cache
  // ==========================================================================
  // Every lookup gets one result, in any order. A good result is followed
  // by one tile read of its entry, the reads in any order, of any length.
  // The header client keeps one read in flight on its own ID.
  pa_hdr_if hdr ();
  pa_rd_if tile_rd ();
  pa_rd_if hdr_rd ();
  pa_rd_if mesh_rd ();
  pa_rd_if layer_rd ();
  pa_rd_if debug_rd ();

  logic [ENTRIES-1:0] looked_up;
  logic [ENTRIES-1:0] need_tile;
  logic               hdr_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_up <= '0;
      need_tile <= '0;
      hdr_open  <= 1'b0;
    end else begin
      if (hdr.lk_valid && hdr.lk_ready) begin
        looked_up[entry_t'(hdr.lk_entry)] <= 1'b1;
      end
      if (hdr.res_valid) begin
        looked_up[res_entry] <= 1'b0;
        need_tile[res_entry] <= !res_err;
      end
      if (tile_rd.req_valid && tile_rd.req_ready) begin
        need_tile[tile_entry] <= 1'b0;
      end
      if (hdr_rd.req_valid && hdr_rd.req_ready) begin
        hdr_open <= 1'b1;
      end else if (hdr_rd.rsp_valid && hdr_rd.rsp_last) begin
        hdr_open <= 1'b0;
      end
    end
  end

  assign hdr.lk_ready  = lk_ready;
  assign hdr.res_valid = res_valid && res_entry < entry_t'(ENTRIES) && looked_up[res_entry];
  assign hdr.res_entry = res_entry;
  assign hdr.res_hdr   = '0;
  assign hdr.res_err   = res_err;

  assign tile_rd.req_valid = tile_valid && tile_entry < entry_t'(ENTRIES) && need_tile[tile_entry];
  assign tile_rd.req_addr  = '0;
  assign tile_rd.req_len   = AXI_LEN_W'(tile_len);
  assign tile_rd.req_tag   = RD_TAG_W'(tile_entry);

  assign hdr_rd.req_valid  = hdr_valid && !hdr_open;
  assign hdr_rd.req_addr   = '0;
  assign hdr_rd.req_len    = '0;
  assign hdr_rd.req_tag    = '0;

  assign mesh_rd.req_valid  = 1'b0;
  assign mesh_rd.req_addr   = '0;
  assign mesh_rd.req_len    = '0;
  assign mesh_rd.req_tag    = '0;
  assign layer_rd.req_valid = 1'b0;
  assign layer_rd.req_addr  = '0;
  assign layer_rd.req_len   = '0;
  assign layer_rd.req_tag   = '0;
  assign debug_rd.req_valid = 1'b0;
  assign debug_rd.req_addr  = '0;
  assign debug_rd.req_len   = '0;
  assign debug_rd.req_tag   = '0;

  // ==========================================================================
  // Decoder
  // ==========================================================================
  // The decoder pops a complete head at any time. The beat data is not
  // looked at, so the beat store is left out of the proof by its cone.
  pa_ring_if ring ();

  assign ring.head_pop = head_pop && ring.head_valid;
  assign ring.rd_en    = 1'b0;
  assign ring.rd_beat  = '0;

  // ==========================================================================
  // Units
  // ==========================================================================
  logic busy;
  logic evt_tile_err;
  logic cnt_tile_read;
  logic cnt_tile_beat;
  logic cnt_hdr_read;
  logic cnt_mesh_beat;
  logic cnt_layer_beat;

  pa_axi_rd u_axi_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi           (axi),
      .mesh_rd       (mesh_rd),
      .hdr_rd        (hdr_rd),
      .tile_rd       (tile_rd),
      .layer_rd      (layer_rd),
      .debug_rd      (debug_rd),
      .busy          (busy),
      .cnt_tile_read (cnt_tile_read),
      .cnt_tile_beat (cnt_tile_beat),
      .cnt_hdr_read  (cnt_hdr_read),
      .cnt_mesh_beat (cnt_mesh_beat),
      .cnt_layer_beat(cnt_layer_beat)
  );

  pa_fill_ring #(
      .ENTRIES(ENTRIES)
  ) u_fill_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .abort       (1'b0),
      .fill_req    (fill_req),
      .hdr         (hdr),
      .tile_rsp    (tile_rd),
      .ring        (ring),
      .evt_tile_err(evt_tile_err)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  pa_fill_prop_chk #(
      .ENTRIES   (ENTRIES),
      .SLOT_TAG_W(2)
  ) u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (1'b0),
      .arvalid    (axi.arvalid),
      .arready    (axi.arready),
      .arid       (axi.arid),
      .arlen      (axi.arlen),
      .rvalid     (axi.rvalid),
      .rready     (axi.rready),
      .rid        (axi.rid),
      .rlast      (axi.rlast),
      .tile_valid (tile_rd.rsp_valid),
      .tile_tag   (tile_rd.rsp_tag),
      .tile_last  (tile_rd.rsp_last),
      .alloc      (hdr.lk_valid && hdr.lk_ready),
      .alloc_entry(entry_t'(hdr.lk_entry)),
      .alloc_slot (fill_req.data.slot[1:0]),
      .res_valid  (hdr.res_valid),
      .res_entry  (hdr.res_entry),
      .res_err    (hdr.res_err),
      .pop        (ring.head_pop),
      .pop_slot   (ring.head_slot[1:0])
  );

  // ==========================================================================
  // Reach
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_interleaved : cover (axi.rvalid && !axi.rlast && (sub_open & ~r_pick) != '0);
      c_ring_wrap : cover (ring.head_pop && u_prop.pop_count == entry_t'(ENTRIES - 1));
      c_ring_full : cover (fill_req.valid && !fill_req.ready && u_fill_ring.used == ENTRIES);
    end
  end

endmodule
