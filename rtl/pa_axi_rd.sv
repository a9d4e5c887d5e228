// ============================================================================
// pa_axi_rd.sv : AXI read engine with per-client ID pools
// ============================================================================

module pa_axi_rd
  import pa_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           pa_axi_if.mgr   axi,
           pa_rd_if.engine mesh_rd,
           pa_rd_if.engine hdr_rd,
           pa_rd_if.engine tile_rd,
           pa_rd_if.engine layer_rd,
           pa_rd_if.engine debug_rd,
    output logic           busy,
    output logic           cnt_tile_read,
    output logic           cnt_tile_beat,
    output logic           cnt_hdr_read,
    output logic           cnt_mesh_beat,
    output logic           cnt_layer_beat
);

  localparam int unsigned IdCount = 2 ** AXI_ID_W;
  localparam int unsigned ArWidth = AXI_ADDR_W + AXI_ID_W + AXI_LEN_W;
  localparam int unsigned ArDepth = 2;
  localparam int unsigned LayerReads = 16;
  localparam int unsigned LayerCountW = $clog2(LayerReads + 1);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_LEN_W-1:0]  len;
  } ar_word_t;

  // ==========================================================================
  // ID pools
  // ==========================================================================
  function automatic logic [AXI_ID_W-1:0] pool_base(input rd_client_e client);
    case (client)
      CLIENT_MESH:  return AXI_ID_W'(MESH_ID_BASE);
      CLIENT_HDR:   return AXI_ID_W'(HDR_ID_BASE);
      CLIENT_TILE:  return AXI_ID_W'(TILE_ID_BASE);
      CLIENT_LAYER: return AXI_ID_W'(LAYER_ID_BASE);
      default:      return AXI_ID_W'(DEBUG_ID_BASE);
    endcase
  endfunction

  function automatic rd_client_e client_of(input logic [AXI_ID_W-1:0] id);
    if (id < AXI_ID_W'(HDR_ID_BASE)) begin
      return CLIENT_TILE;
    end else if (id < AXI_ID_W'(MESH_ID_BASE)) begin
      return CLIENT_HDR;
    end else if (id < AXI_ID_W'(LAYER_ID_BASE)) begin
      return CLIENT_MESH;
    end else if (id < AXI_ID_W'(DEBUG_ID_BASE)) begin
      return CLIENT_LAYER;
    end
    return CLIENT_DEBUG;
  endfunction

  // A layer ID carries several reads at once, in order
  function automatic logic shared_id(input logic [AXI_ID_W-1:0] id);
    return (id >= AXI_ID_W'(LAYER_ID_BASE)) && (id < AXI_ID_W'(LAYER_ID_BASE + LAYER_IDS));
  endfunction

  // ==========================================================================
  // Client requests
  // ==========================================================================
  logic     [      NUM_CLIENTS-1:0]                 req_valid;
  logic     [      NUM_CLIENTS-1:0]                 req_ready;
  logic     [      NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] req_addr;
  logic     [      NUM_CLIENTS-1:0][ AXI_LEN_W-1:0] req_len;
  logic     [      NUM_CLIENTS-1:0][  RD_TAG_W-1:0] req_tag;
  logic     [      NUM_CLIENTS-1:0][  AXI_ID_W-1:0] req_id;
  logic     [      NUM_CLIENTS-1:0]                 eligible;
  logic     [      NUM_CLIENTS-1:0]                 grant;

  logic     [          IdCount-1:0]                 id_busy;
  logic     [          IdCount-1:0]                 id_open;
  logic     [          IdCount-1:0]                 id_full;
  logic     [      LayerCountW-1:0]                 layer_count  [LAYER_IDS];
  logic                                             ar_in_ready;
  logic                                             ar_push;
  ar_word_t                                         ar_in;
  ar_word_t                                         ar_out;
  logic                                             ar_out_valid;
  logic     [$clog2(ArDepth+1)-1:0]                 ar_count;

  assign req_valid[CLIENT_MESH]  = mesh_rd.req_valid;
  assign req_valid[CLIENT_HDR]   = hdr_rd.req_valid;
  assign req_valid[CLIENT_TILE]  = tile_rd.req_valid;
  assign req_valid[CLIENT_LAYER] = layer_rd.req_valid;
  assign req_valid[CLIENT_DEBUG] = debug_rd.req_valid;

  assign req_addr[CLIENT_MESH]   = mesh_rd.req_addr;
  assign req_addr[CLIENT_HDR]    = hdr_rd.req_addr;
  assign req_addr[CLIENT_TILE]   = tile_rd.req_addr;
  assign req_addr[CLIENT_LAYER]  = layer_rd.req_addr;
  assign req_addr[CLIENT_DEBUG]  = debug_rd.req_addr;

  assign req_len[CLIENT_MESH]    = mesh_rd.req_len;
  assign req_len[CLIENT_HDR]     = hdr_rd.req_len;
  assign req_len[CLIENT_TILE]    = tile_rd.req_len;
  assign req_len[CLIENT_LAYER]   = layer_rd.req_len;
  assign req_len[CLIENT_DEBUG]   = debug_rd.req_len;

  assign req_tag[CLIENT_MESH]    = mesh_rd.req_tag;
  assign req_tag[CLIENT_HDR]     = hdr_rd.req_tag;
  assign req_tag[CLIENT_TILE]    = tile_rd.req_tag;
  assign req_tag[CLIENT_LAYER]   = layer_rd.req_tag;
  assign req_tag[CLIENT_DEBUG]   = debug_rd.req_tag;

  assign mesh_rd.req_ready       = req_ready[CLIENT_MESH];
  assign hdr_rd.req_ready        = req_ready[CLIENT_HDR];
  assign tile_rd.req_ready       = req_ready[CLIENT_TILE];
  assign layer_rd.req_ready      = req_ready[CLIENT_LAYER];
  assign debug_rd.req_ready      = req_ready[CLIENT_DEBUG];

  // ==========================================================================
  // Fixed-priority arbitration
  // ==========================================================================
  // A request whose ID is still outstanding waits, so a client that reuses a
  // tag early stalls only itself. A layer ID waits only when its count of
  // reads in flight is full.
  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      req_id[c]   = pool_base(rd_client_e'(c)) + req_tag[c];
      eligible[c] = req_valid[c] && !id_full[req_id[c]];
    end
  end

  always_comb begin
    grant = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (eligible[c] && ar_in_ready && grant == '0) begin
        grant[c] = 1'b1;
      end
    end
  end

  assign req_ready = grant;
  assign ar_push   = |grant;

  always_comb begin
    ar_in = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (grant[c]) begin
        ar_in.addr = req_addr[c];
        ar_in.id   = req_id[c];
        ar_in.len  = req_len[c];
      end
    end
  end

  // ==========================================================================
  // AR queue
  // ==========================================================================
  pa_fifo #(
      .DEPTH(ArDepth),
      .WIDTH(ArWidth)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ar_push),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(axi.arready),
      .out_data (ar_out),
      .count    (ar_count)
  );

  // Gated by the reset itself, so that arvalid is low from the first clock
  // of a reset, before the queue state has been cleared.
  assign axi.arvalid = ar_out_valid && rst_n;
  assign axi.araddr  = ar_out.addr;
  assign axi.arid    = ar_out.id;
  assign axi.arlen   = ar_out.len;
  assign axi.arsize  = AXI_SIZE_32B;
  assign axi.arburst = AXI_BURST_INC;
  assign axi.arlock  = 1'b0;
  assign axi.arcache = AXI_CACHE_RD;
  assign axi.arprot  = AXI_PROT_RD;
  assign axi.arqos   = '0;

  // ==========================================================================
  // R capture
  // ==========================================================================
  // Buffer space is reserved before every request, so rready is simply the
  // reset state of the core domain.
  assign axi.rready = rst_n;

  logic                         r_valid;
  logic       [   AXI_ID_W-1:0] r_id;
  logic       [ AXI_DATA_W-1:0] r_data;
  logic                         r_err;
  logic                         r_last;
  logic                         r_known;
  rd_client_e                   r_client;
  logic       [   RD_TAG_W-1:0] r_tag;
  logic       [NUM_CLIENTS-1:0] rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= axi.rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.rvalid) begin
      r_id   <= axi.rid;
      r_data <= axi.rdata;
      r_err  <= axi.rresp[1];
      r_last <= axi.rlast;
    end
  end

  // ==========================================================================
  // Beat routing
  // ==========================================================================
  // A beat for an ID that is not outstanding is dropped rather than handed
  // to a client that holds no buffer for it. Layer beats go out in arrival
  // order, which is issue order within each layer ID.
  assign r_known  = r_valid && id_open[r_id];
  assign r_client = client_of(r_id);
  assign r_tag    = r_id - pool_base(r_client);

  always_comb begin
    rsp_valid = '0;
    rsp_valid[r_client] = r_known;
  end

  assign mesh_rd.rsp_valid  = rsp_valid[CLIENT_MESH];
  assign hdr_rd.rsp_valid   = rsp_valid[CLIENT_HDR];
  assign tile_rd.rsp_valid  = rsp_valid[CLIENT_TILE];
  assign layer_rd.rsp_valid = rsp_valid[CLIENT_LAYER];
  assign debug_rd.rsp_valid = rsp_valid[CLIENT_DEBUG];

  assign mesh_rd.rsp_tag    = r_tag;
  assign hdr_rd.rsp_tag     = r_tag;
  assign tile_rd.rsp_tag    = r_tag;
  assign layer_rd.rsp_tag   = r_tag;
  assign debug_rd.rsp_tag   = r_tag;

  assign mesh_rd.rsp_data   = r_data;
  assign hdr_rd.rsp_data    = r_data;
  assign tile_rd.rsp_data   = r_data;
  assign layer_rd.rsp_data  = r_data;
  assign debug_rd.rsp_data  = r_data;

  assign mesh_rd.rsp_last   = r_last;
  assign hdr_rd.rsp_last    = r_last;
  assign tile_rd.rsp_last   = r_last;
  assign layer_rd.rsp_last  = r_last;
  assign debug_rd.rsp_last  = r_last;

  assign mesh_rd.rsp_err    = r_err;
  assign hdr_rd.rsp_err     = r_err;
  assign tile_rd.rsp_err    = r_err;
  assign layer_rd.rsp_err   = r_err;
  assign debug_rd.rsp_err   = r_err;

  // ==========================================================================
  // Outstanding IDs
  // ==========================================================================
  // Every other ID holds at most one read, marked in id_busy. A layer ID
  // counts its reads instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      if (r_known && r_last && !shared_id(r_id)) begin
        id_busy[r_id] <= 1'b0;
      end
      if (ar_push && !shared_id(ar_in.id)) begin
        id_busy[ar_in.id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < LAYER_IDS; t++) begin
      if (!rst_n) begin
        layer_count[t] <= '0;
      end else begin
        logic add;
        logic done;
        add  = ar_push && (ar_in.id == AXI_ID_W'(LAYER_ID_BASE + t));
        done = r_known && r_last && (r_id == AXI_ID_W'(LAYER_ID_BASE + t));
        layer_count[t] <= layer_count[t] + LayerCountW'(add) - LayerCountW'(done);
      end
    end
  end

  always_comb begin
    id_open = id_busy;
    id_full = id_busy;
    for (int t = 0; t < LAYER_IDS; t++) begin
      id_open[LAYER_ID_BASE+t] = layer_count[t] != '0;
      id_full[LAYER_ID_BASE+t] = layer_count[t] == LayerCountW'(LayerReads);
    end
  end

  // The AR queue holds only IDs already counted as open, so its count adds
  // nothing to the busy flag. A request offered in this clock counts too,
  // because a flush in the clock of its grant would clear the state that
  // its read returns to. With no ID open every offered request is granted,
  // so this equals counting the grant, on a shorter path.
  assign busy = (|id_open) || (|req_valid);

  // ==========================================================================
  // Counter pulses
  // ==========================================================================
  assign cnt_tile_read = grant[CLIENT_TILE];
  assign cnt_hdr_read = grant[CLIENT_HDR];
  assign cnt_tile_beat = rsp_valid[CLIENT_TILE];
  assign cnt_mesh_beat = rsp_valid[CLIENT_MESH];
  assign cnt_layer_beat = rsp_valid[CLIENT_LAYER];

  // verilator lint_off UNUSEDSIGNAL
  // EXOKAY counts as OKAY, so only the error bit of rresp matters.
  logic unused_status;
  assign unused_status = ^{ar_count, axi.rresp[0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
