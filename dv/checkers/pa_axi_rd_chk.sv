// ============================================================================
// pa_axi_rd_chk.sv : AXI read engine protocol and ID checks
// ============================================================================

module pa_axi_rd_chk
  import pa_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 arvalid,
    input logic                                 arready,
    input logic [ AXI_ADDR_W-1:0]               araddr,
    input logic [   AXI_ID_W-1:0]               arid,
    input logic [  AXI_LEN_W-1:0]               arlen,
    input logic [            2:0]               arsize,
    input logic [            1:0]               arburst,
    input logic                                 rvalid,
    input logic                                 rready,
    input logic [   AXI_ID_W-1:0]               rid,
    input logic                                 rlast,
    input logic [NUM_CLIENTS-1:0]               req_valid,
    input logic [NUM_CLIENTS-1:0]               req_ready,
    input logic [NUM_CLIENTS-1:0][RD_TAG_W-1:0] req_tag,
    input logic [NUM_CLIENTS-1:0]               rsp_valid,
    input logic                                 busy
);

  localparam int unsigned IdCount = 2 ** AXI_ID_W;
  localparam int unsigned LayerReads = 16;
  localparam int unsigned LayerCountW = $clog2(LayerReads + 1);

  function automatic logic shared_id(input logic [AXI_ID_W-1:0] id);
    return (id >= AXI_ID_W'(LAYER_ID_BASE)) && (id < AXI_ID_W'(LAYER_ID_BASE + LAYER_IDS));
  endfunction

  // ==========================================================================
  // Reads outstanding at the port
  // ==========================================================================
  // A read is outstanding from its address handshake to its last beat. A
  // layer ID counts its reads, and every other ID holds a flag, so that the
  // formal form carries one bit for each of them.
  logic [    IdCount-1:0] id_open;
  logic [LayerCountW-1:0] layer_reads [LAYER_IDS];
  logic [    IdCount-1:0] outstanding;
  logic                   ar_fire;
  logic                   r_fire;

  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_open <= '0;
      for (int t = 0; t < LAYER_IDS; t++) begin
        layer_reads[t] <= '0;
      end
    end else begin
      for (int i = 0; i < IdCount; i++) begin
        if (r_fire && rlast && rid == AXI_ID_W'(i)) begin
          id_open[i] <= 1'b0;
        end
        if (ar_fire && arid == AXI_ID_W'(i) && !shared_id(arid)) begin
          id_open[i] <= 1'b1;
        end
      end
      for (int t = 0; t < LAYER_IDS; t++) begin
        logic add;
        logic done;
        add  = ar_fire && arid == AXI_ID_W'(LAYER_ID_BASE + t);
        done = r_fire && rlast && rid == AXI_ID_W'(LAYER_ID_BASE + t) && layer_reads[t] != '0;
        layer_reads[t] <= layer_reads[t] + LayerCountW'(add) - LayerCountW'(done);
      end
    end
  end

  always_comb begin
    outstanding = id_open;
    for (int t = 0; t < LAYER_IDS; t++) begin
      outstanding[LAYER_ID_BASE+t] = layer_reads[t] != '0;
    end
  end

  // ==========================================================================
  // ID reuse
  // ==========================================================================
  // Checked on arvalid rather than on the handshake, because the engine books
  // an ID when it grants the request, before the address reaches the port.
  logic                   ok_id_idle;
  logic                   ok_layer_room;
  logic [LayerCountW-1:0] ar_layer_reads;

  always_comb begin
    ar_layer_reads = '0;
    for (int t = 0; t < LAYER_IDS; t++) begin
      if (arid == AXI_ID_W'(LAYER_ID_BASE + t)) begin
        ar_layer_reads = layer_reads[t];
      end
    end
  end

  assign ok_id_idle    = !arvalid || shared_id(arid) || !id_open[arid];
  assign ok_layer_room = !arvalid || !shared_id(arid) || ar_layer_reads < LayerCountW'(LayerReads);

`ifdef FORMAL
  // The layer limit is checked in simulation only. Its proof has to relate
  // the engine's counters to the port's, which abc pdr does not close in
  // the time given to a proof.
  always_comb begin
    if (rst_n) begin
      a_id_not_reused : assert (ok_id_idle);
      a_grant_busy_formal : assert (req_ready == '0 || busy);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_formal;
  assign unused_formal = ^{araddr, arlen, arsize, arburst, req_valid, req_tag, rsp_valid,
                           outstanding, ok_layer_room};
  // verilator lint_on UNUSEDSIGNAL
`else
  localparam int unsigned PageBytes = 2 ** AXI_4KB_SHIFT;
  localparam int unsigned QueueW = $clog2(LayerReads);

  // ==========================================================================
  // Read lengths
  // ==========================================================================
  // Each ID keeps the lengths of its reads in issue order. The beats of an ID
  // must match the oldest of them, beat count and rlast alike.
  logic [AXI_LEN_W-1:0] queue_len  [IdCount] [LayerReads];
  logic [   QueueW-1:0] queue_head [IdCount];
  logic [     QueueW:0] queue_count[IdCount];
  logic [AXI_LEN_W-1:0] beats_seen [IdCount];
  logic [AXI_LEN_W-1:0] oldest_len;
  logic [         12:0] page_end;

  assign page_end   = 13'(araddr[AXI_4KB_SHIFT-1:0]) + 13'((32'(arlen) + 1) * AXI_BEAT_BYTES);
  assign oldest_len = queue_len[rid][queue_head[rid]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IdCount; i++) begin
        queue_head[i]  <= '0;
        queue_count[i] <= '0;
        beats_seen[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < IdCount; i++) begin
        logic push;
        logic pop;
        push = ar_fire && arid == AXI_ID_W'(i) && 32'(queue_count[i]) < LayerReads;
        pop  = r_fire && rid == AXI_ID_W'(i) && queue_count[i] != '0 && rlast;
        if (push) begin
          queue_len[i][queue_head[i]+QueueW'(queue_count[i])] <= arlen;
        end
        if (r_fire && rid == AXI_ID_W'(i) && queue_count[i] != '0) begin
          beats_seen[i] <= rlast ? '0 : beats_seen[i] + 1'b1;
        end
        if (pop) begin
          queue_head[i] <= queue_head[i] + 1'b1;
        end
        queue_count[i] <= queue_count[i] + (QueueW + 1)'(push) - (QueueW + 1)'(pop);
      end
    end
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arid
  ) && $stable(
      arlen
  ))
  else $error("pa_axi_rd: AR changed while stalled");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arsize == AXI_SIZE_32B && arburst == AXI_BURST_INC && araddr[4:0] == '0)
  else $error("pa_axi_rd: bad AR size, burst or alignment");

  a_id_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) ok_id_idle)
  else $error("pa_axi_rd: ID %0d presented while a read on it is outstanding", arid);

  a_layer_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ok_layer_room)
  else $error("pa_axi_rd: layer ID %0d presented with %0d reads in flight", arid, ar_layer_reads);

  a_id_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid < AXI_ID_W'(LAYER_ID_BASE + LAYER_IDS) || arid >= AXI_ID_W'(DEBUG_ID_BASE))
  else $error("pa_axi_rd: unused ID %0d issued", arid);

  a_tile_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arid < AXI_ID_W'(HDR_ID_BASE) |-> arlen < AXI_LEN_W'(SECTORS_PER_TILE))
  else $error("pa_axi_rd: tile read of %0d beats", arlen + 1);

  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && (arid == AXI_ID_W'(DEBUG_ID_BASE)
      || (arid >= AXI_ID_W'(HDR_ID_BASE) && arid < AXI_ID_W'(MESH_ID_BASE))) |-> arlen == '0)
  else $error("pa_axi_rd: header or debug read of %0d beats", arlen + 1);

  a_row_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arid >= AXI_ID_W'(MESH_ID_BASE) && arid < AXI_ID_W'(DEBUG_ID_BASE)
      |-> arlen < AXI_LEN_W'(MAX_ROW_BEATS) && page_end <= 13'(PageBytes))
  else $error("pa_axi_rd: row read crosses 4 KB or exceeds 16 beats");

  // ==========================================================================
  // Read data channel
  // ==========================================================================
  a_rready :
  assert property (@(posedge clk) rst_n |-> rready)
  else $error("pa_axi_rd: rready low out of reset");

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> outstanding[rid])
  else $error("pa_axi_rd: R beat for ID %0d with no read outstanding", rid);

  a_r_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && queue_count[rid] != '0 |-> rlast == (beats_seen[rid] == oldest_len))
  else
    $error(
        "pa_axi_rd: ID %0d rlast at beat %0d of the oldest read of %0d",
        rid,
        beats_seen[rid],
        oldest_len + 1
    );

  // ==========================================================================
  // Clients
  // ==========================================================================
  a_mesh_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[CLIENT_MESH] |-> req_tag[CLIENT_MESH] < RD_TAG_W'(MESH_IDS))
  else $error("pa_axi_rd: mesh tag out of pool");

  a_hdr_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[CLIENT_HDR] |-> req_tag[CLIENT_HDR] < RD_TAG_W'(HDR_IDS))
  else $error("pa_axi_rd: header tag out of pool");

  a_tile_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[CLIENT_TILE] |-> req_tag[CLIENT_TILE] < RD_TAG_W'(TILE_IDS))
  else $error("pa_axi_rd: tile tag out of pool");

  a_layer_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[CLIENT_LAYER] |-> req_tag[CLIENT_LAYER] < RD_TAG_W'(LAYER_IDS))
  else $error("pa_axi_rd: layer tag out of pool");

  a_debug_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[CLIENT_DEBUG] |-> req_tag[CLIENT_DEBUG] < RD_TAG_W'(DEBUG_IDS))
  else $error("pa_axi_rd: debug tag out of pool");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready))
  else $error("pa_axi_rd: more than one client granted");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0)
  else $error("pa_axi_rd: grant without request");

  a_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid))
  else $error("pa_axi_rd: beat delivered to two clients");

  a_idle_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != '0 |-> busy)
  else $error("pa_axi_rd: busy low with reads outstanding");

  a_grant_busy :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready != '0 |-> busy)
  else $error("pa_axi_rd: read granted in a clock without busy");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic [NUM_CLIENTS-1:0] id_wait;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      logic [AXI_ID_W-1:0] id;
      case (rd_client_e'(c))
        CLIENT_MESH:  id = AXI_ID_W'(MESH_ID_BASE) + req_tag[c];
        CLIENT_HDR:   id = AXI_ID_W'(HDR_ID_BASE) + req_tag[c];
        CLIENT_TILE:  id = AXI_ID_W'(TILE_ID_BASE) + req_tag[c];
        CLIENT_LAYER: id = AXI_ID_W'(LAYER_ID_BASE) + req_tag[c];
        default:      id = AXI_ID_W'(DEBUG_ID_BASE) + req_tag[c];
      endcase
      id_wait[c] = req_valid[c] && !req_ready[c] && !shared_id(id) && id_open[id];
    end
  end

  c_busy_id_wait :
  cover property (@(posedge clk) disable iff (!rst_n) id_wait != '0);

  c_all_tile_ids :
  cover property (@(posedge clk) disable iff (!rst_n) &outstanding[TILE_ID_BASE+:TILE_IDS]);
`endif

endmodule
