// ============================================================================
// pa_fill_fv.sv : formal harness for tile reads through the fill ring
// ============================================================================

module pa_fill_fv
  import pa_pkg::*;
#(
    parameter int unsigned ENTRIES = 3,
    parameter bit          ANY_TAG = 1'b0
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
    input logic [              RD_TAG_W-1:0] tile_tag,
    input logic                              hdr_valid,
    input logic [              RD_TAG_W-1:0] hdr_tag,
    input logic                              mesh_valid,
    input logic [              RD_TAG_W-1:0] mesh_tag,
    input logic                              layer_valid,
    input logic [              RD_TAG_W-1:0] layer_tag,
    input logic                              debug_valid,
    input logic [              RD_TAG_W-1:0] debug_tag,
    input logic                              head_pop,
    input logic                              arready,
    input logic                              rvalid,
    input logic [              AXI_ID_W-1:0] rid,
    input logic [                       1:0] rresp,
    input logic                              row_last
);

  localparam int unsigned EntryW = $clog2(ENTRIES);
  localparam int unsigned BeatW = $clog2(MAX_TILE_BEATS);
  localparam int unsigned IdCount = 2 ** AXI_ID_W;
  localparam int unsigned LayerCountW = 5;
  localparam int unsigned Ids = ENTRIES + 1;
  localparam int unsigned HdrId = HDR_ID_BASE;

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
  // Each tile read in flight returns its beats in order, with rlast on the
  // last, interleaved with the other IDs in any pattern and with any
  // response. The tile IDs are the ring entries, and one header ID is in
  // use. With ANY_TAG every client is free, and any beat of a read in
  // flight may be its last. A layer ID ends its oldest read.
  pa_axi_if axi ();

  logic [IdCount-1:0] r_pick;
  logic [IdCount-1:0] ar_pick;
  logic               ar_fire;
  logic               r_fire;
  logic               r_ok;

  assign ar_fire     = axi.arvalid && axi.arready;
  assign r_fire      = axi.rvalid && axi.rready;
  assign ar_pick     = IdCount'(1) << axi.arid;
  assign r_pick      = IdCount'(1) << rid;

  assign axi.arready = arready;
  assign axi.rvalid  = rvalid && rst_n;
  assign axi.rid     = rid;
  assign axi.rdata   = '0;
  assign axi.rresp   = rresp;

  always_comb begin
    assume (!rvalid || r_ok);
  end

  if (ANY_TAG) begin : g_any_sub
    logic [    IdCount-1:0] open;
    logic [LayerCountW-1:0] layer_open[LAYER_IDS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open <= '0;
        for (int t = 0; t < LAYER_IDS; t++) begin
          layer_open[t] <= '0;
        end
      end else begin
        open <= (open & ~(r_fire && row_last ? r_pick : '0)) | (ar_fire ? ar_pick : '0);
        for (int t = 0; t < LAYER_IDS; t++) begin
          logic add;
          logic done;
          add  = ar_fire && axi.arid == AXI_ID_W'(LAYER_ID_BASE + t);
          done = r_fire && row_last && rid == AXI_ID_W'(LAYER_ID_BASE + t);
          layer_open[t] <= layer_open[t] + LayerCountW'(add) - LayerCountW'(done);
        end
      end
    end

    always_comb begin
      r_ok = open[rid];
      for (int t = 0; t < LAYER_IDS; t++) begin
        if (rid == AXI_ID_W'(LAYER_ID_BASE + t)) begin
          r_ok = layer_open[t] != '0;
        end
      end
    end

    assign axi.rlast = row_last;
  end else begin : g_fill_sub
    logic        [Ids-1:0]            open;
    logic        [Ids-1:0][BeatW-1:0] left;
    logic        [Ids-1:0]            sel_r;
    logic        [Ids-1:0]            sel_ar;
    int unsigned                      r_index;

    assign sel_ar = {ar_pick[HdrId], ar_pick[ENTRIES-1:0]};
    assign sel_r  = {r_pick[HdrId], r_pick[ENTRIES-1:0]};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open <= '0;
      end else begin
        for (int i = 0; i < Ids; i++) begin
          if (r_fire && sel_r[i]) begin
            left[i] <= left[i] - 1'b1;
            if (left[i] == '0) begin
              open[i] <= 1'b0;
            end
          end
          if (ar_fire && sel_ar[i]) begin
            open[i] <= 1'b1;
            left[i] <= BeatW'(axi.arlen);
          end
        end
      end
    end

    assign r_index   = sel_r[ENTRIES] ? ENTRIES : int'(entry_t'(rid));
    assign r_ok      = (sel_r & open) != '0;
    assign axi.rlast = r_ok && left[r_index] == '0;
  end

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

  assign fill_req.valid = fill_valid;
  assign fill_req.data  = '{tx: '0, ty: '0, slot: SLOT_W'(fill_slot), ticket: ticket};

  // ==========================================================================
  // Read clients
  // ==========================================================================
  // Every header lookup gets one result, in any order. A good result is
  // followed by one tile read of its entry, the reads in any order, of any
  // length. The tile client may also present the tag of an entry whose read
  // has not yet delivered its last beat, and the header client presents its
  // tag at any time. With ANY_TAG every client presents any tag of its pool
  // at any time, and the ring is left out by its cone.
  pa_hdr_if hdr ();
  pa_rd_if tile_rd ();
  pa_rd_if hdr_rd ();
  pa_rd_if mesh_rd ();
  pa_rd_if layer_rd ();
  pa_rd_if debug_rd ();

  logic   [ENTRIES-1:0] looked_up;
  logic   [ENTRIES-1:0] need_tile;
  logic   [ENTRIES-1:0] tile_busy;
  logic                 tile_offered;
  entry_t               rsp_entry;

  assign tile_offered = ((need_tile | tile_busy) & (ENTRIES'(1) << tile_entry)) != '0;
  assign rsp_entry    = entry_t'(tile_rd.rsp_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_up <= '0;
      need_tile <= '0;
      tile_busy <= '0;
    end else begin
      if (hdr.lk_valid && hdr.lk_ready) begin
        looked_up[entry_t'(hdr.lk_entry)] <= 1'b1;
      end
      if (hdr.res_valid) begin
        looked_up[res_entry] <= 1'b0;
        need_tile[res_entry] <= !res_err;
      end
      if (tile_rd.rsp_valid && tile_rd.rsp_last) begin
        tile_busy[rsp_entry] <= 1'b0;
      end
      if (tile_rd.req_valid && tile_rd.req_ready) begin
        need_tile[tile_entry] <= 1'b0;
        tile_busy[tile_entry] <= 1'b1;
      end
    end
  end

  assign hdr.lk_ready  = lk_ready;
  assign hdr.res_valid = res_valid && res_entry < entry_t'(ENTRIES) && looked_up[res_entry];
  assign hdr.res_entry = res_entry;
  assign hdr.res_hdr   = '0;
  assign hdr.res_err   = res_err;

  if (ANY_TAG) begin : g_any_clients
    assign tile_rd.req_valid  = tile_valid && tile_tag < RD_TAG_W'(TILE_IDS);
    assign tile_rd.req_tag    = tile_tag;
    assign hdr_rd.req_valid   = hdr_valid && hdr_tag < RD_TAG_W'(HDR_IDS);
    assign hdr_rd.req_tag     = hdr_tag;
    assign mesh_rd.req_valid  = mesh_valid && mesh_tag < RD_TAG_W'(MESH_IDS);
    assign mesh_rd.req_tag    = mesh_tag;
    assign layer_rd.req_valid = layer_valid && layer_tag < RD_TAG_W'(LAYER_IDS);
    assign layer_rd.req_tag   = layer_tag;
    assign debug_rd.req_valid = debug_valid && debug_tag < RD_TAG_W'(DEBUG_IDS);
    assign debug_rd.req_tag   = debug_tag;
  end else begin : g_fill_clients
    assign tile_rd.req_valid  = tile_valid && tile_offered;
    assign tile_rd.req_tag    = RD_TAG_W'(tile_entry);
    assign hdr_rd.req_valid   = hdr_valid;
    assign hdr_rd.req_tag     = '0;
    assign mesh_rd.req_valid  = 1'b0;
    assign mesh_rd.req_tag    = '0;
    assign layer_rd.req_valid = 1'b0;
    assign layer_rd.req_tag   = '0;
    assign debug_rd.req_valid = 1'b0;
    assign debug_rd.req_tag   = '0;
  end

  assign tile_rd.req_addr  = '0;
  assign tile_rd.req_len   = AXI_LEN_W'(tile_len);
  assign hdr_rd.req_addr   = '0;
  assign hdr_rd.req_len    = '0;
  assign mesh_rd.req_addr  = '0;
  assign mesh_rd.req_len   = '0;
  assign layer_rd.req_addr = '0;
  assign layer_rd.req_len  = '0;
  assign debug_rd.req_addr = '0;
  assign debug_rd.req_len  = '0;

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
  // The ring properties hold only for clients that keep its rules
  if (!ANY_TAG) begin : g_ring_props
    pa_fill_prop_chk #(
        .ENTRIES   (ENTRIES),
        .SLOT_TAG_W(2)
    ) u_prop (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (1'b0),
        .rd_grant   (u_axi_rd.grant),
        .rd_open    (u_axi_rd.id_open),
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
  end

  pa_axi_rd_chk u_axi_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .arvalid  (axi.arvalid),
      .arready  (axi.arready),
      .araddr   (axi.araddr),
      .arid     (axi.arid),
      .arlen    (axi.arlen),
      .arsize   (axi.arsize),
      .arburst  (axi.arburst),
      .rvalid   (axi.rvalid),
      .rready   (axi.rready),
      .rid      (axi.rid),
      .rlast    (axi.rlast),
      .req_valid(u_axi_rd.req_valid),
      .req_ready(u_axi_rd.req_ready),
      .req_tag  (u_axi_rd.req_tag),
      .rsp_valid(u_axi_rd.rsp_valid),
      .busy     (busy)
  );

  // ==========================================================================
  // Reach
  // ==========================================================================
  if (!ANY_TAG) begin : g_reach
    always_comb begin
      if (rst_n) begin
        c_interleaved :
        cover (axi.rvalid && !axi.rlast && (g_fill_sub.open & ~g_fill_sub.sel_r) != '0);
        c_ring_wrap :
        cover (ring.head_pop && g_ring_props.u_prop.pop_count == entry_t'(ENTRIES - 1));
        c_ring_full : cover (fill_req.valid && !fill_req.ready && u_fill_ring.used == ENTRIES);
        c_tile_tag_held : cover (tile_rd.req_valid && !tile_rd.req_ready && tile_busy[tile_entry]);
        c_hdr_tag_held : cover (hdr_rd.req_valid && !hdr_rd.req_ready && g_fill_sub.open[ENTRIES]);
      end
    end
  end

endmodule
