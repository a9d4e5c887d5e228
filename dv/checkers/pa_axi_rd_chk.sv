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
  localparam int unsigned PageBytes = 2 ** AXI_4KB_SHIFT;

  // ==========================================================================
  // Outstanding reads seen at the port
  // ==========================================================================
  logic [  IdCount-1:0] outstanding;
  logic [AXI_LEN_W-1:0] expect_len  [IdCount];
  logic [AXI_LEN_W-1:0] beats_seen  [IdCount];
  logic                 ar_fire;
  logic                 r_fire;
  logic [         12:0] page_end;

  assign ar_fire  = arvalid && arready;
  assign r_fire   = rvalid && rready;
  assign page_end = 13'(araddr[AXI_4KB_SHIFT-1:0]) + 13'((32'(arlen) + 1) * AXI_BEAT_BYTES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (r_fire) begin
        beats_seen[rid] <= beats_seen[rid] + 1'b1;
        if (rlast) begin
          outstanding[rid] <= 1'b0;
        end
      end
      if (ar_fire) begin
        outstanding[arid] <= 1'b1;
        expect_len[arid]  <= arlen;
        beats_seen[arid]  <= '0;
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
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !outstanding[arid])
  else $error("pa_axi_rd: ID %0d reused while outstanding", arid);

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

  a_r_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && outstanding[rid] |-> rlast == (beats_seen[rid] == expect_len[rid]))
  else
    $error("pa_axi_rd: ID %0d rlast at beat %0d of %0d", rid, beats_seen[rid], expect_len[rid] + 1);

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

endmodule
