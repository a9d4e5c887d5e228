// ============================================================================
// pa_cover_top.sv : cover points at the top-level ports
// ============================================================================

module pa_cover_top
  import pa_pkg::*;
(
    input logic                               clk_core,
    input logic                               rst_core_n,
    input logic                               rst_disp_n,
    input logic                               psel,
    input logic                               penable,
    input logic [NUM_EYES-1:0]                eye_in_frame,
    input logic [NUM_EYES-1:0]                arvalid,
    input logic [NUM_EYES-1:0]                arready,
    input logic [NUM_EYES-1:0]                rvalid,
    input logic [NUM_EYES-1:0]                rready,
    input logic [NUM_EYES-1:0]                rlast,
    input logic [NUM_EYES-1:0][AXI_ID_W-1:0] rid,
    input logic [NUM_EYES-1:0][         1:0] rresp
);

  // 50 us at the 320 MHz core clock
  localparam int unsigned StallClocks = 16000;
  localparam int unsigned StallW = $clog2(StallClocks + 1);
  localparam int unsigned ReadsW = 8;

  // ==========================================================================
  // Error responses per client
  // ==========================================================================
  logic [NUM_CLIENTS-1:0] slverr;
  logic [NUM_CLIENTS-1:0] decerr;

  function automatic rd_client_e id_client(logic [AXI_ID_W-1:0] id);
    if (int'(id) < TILE_ID_BASE + TILE_IDS) begin
      return CLIENT_TILE;
    end else if (int'(id) < HDR_ID_BASE + HDR_IDS) begin
      return CLIENT_HDR;
    end else if (int'(id) < MESH_ID_BASE + MESH_IDS) begin
      return CLIENT_MESH;
    end else if (int'(id) < LAYER_ID_BASE + LAYER_IDS) begin
      return CLIENT_LAYER;
    end
    return CLIENT_DEBUG;
  endfunction

  always_comb begin
    slverr = '0;
    decerr = '0;
    for (int e = 0; e < NUM_EYES; e++) begin
      if (rvalid[e] && rready[e]) begin
        if (rresp[e] == AXI_SLVERR) begin
          slverr[id_client(rid[e])] = 1'b1;
        end
        if (rresp[e] == AXI_DECERR) begin
          decerr[id_client(rid[e])] = 1'b1;
        end
      end
    end
  end

  c_axi_tile_slverr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) slverr[CLIENT_TILE]);

  c_axi_tile_decerr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) decerr[CLIENT_TILE]);

  c_axi_hdr_slverr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) slverr[CLIENT_HDR]);

  c_axi_hdr_decerr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) decerr[CLIENT_HDR]);

  c_axi_mesh_slverr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) slverr[CLIENT_MESH]);

  c_axi_mesh_decerr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) decerr[CLIENT_MESH]);

  c_axi_layer_slverr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) slverr[CLIENT_LAYER]);

  c_axi_layer_decerr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) decerr[CLIENT_LAYER]);

  c_axi_debug_slverr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) slverr[CLIENT_DEBUG]);

  c_axi_debug_decerr :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) decerr[CLIENT_DEBUG]);

  // ==========================================================================
  // Memory stall
  // ==========================================================================
  // A stall is counted while reads are outstanding and no beat arrives.
  logic [ReadsW-1:0] reads  [NUM_EYES];
  logic [StallW-1:0] silent [NUM_EYES];
  logic [NUM_EYES-1:0] stalled;

  for (genvar e = 0; e < NUM_EYES; e++) begin : g_eye
    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        reads[e]  <= '0;
        silent[e] <= '0;
      end else begin
        reads[e] <= reads[e] + ReadsW'(arvalid[e] && arready[e])
            - ReadsW'(rvalid[e] && rready[e] && rlast[e]);
        if (rvalid[e] || reads[e] == '0) begin
          silent[e] <= '0;
        end else if (silent[e] != StallW'(StallClocks)) begin
          silent[e] <= silent[e] + 1'b1;
        end
      end
    end

    assign stalled[e] = silent[e] == StallW'(StallClocks);
  end

  c_stall_50us :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) stalled != '0);

  // ==========================================================================
  // Reset of one domain alone
  // ==========================================================================
  c_core_reset_mid_frame :
  cover property (@(posedge clk_core)
      rst_core_n && rst_disp_n && eye_in_frame != '0 ##1 !rst_core_n && rst_disp_n);

  c_disp_reset_mid_frame :
  cover property (@(posedge clk_core)
      rst_core_n && rst_disp_n && eye_in_frame != '0 ##1 rst_core_n && !rst_disp_n);

  c_core_reset_first_access :
  cover property (@(posedge clk_core)
      !rst_core_n && rst_disp_n ##1 rst_core_n && rst_disp_n && psel && penable);

  c_disp_reset_first_access :
  cover property (@(posedge clk_core)
      rst_core_n && !rst_disp_n ##1 rst_core_n && rst_disp_n && psel && penable);

endmodule
