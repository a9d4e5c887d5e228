// ============================================================================
// pa_tile_store.sv : banked decoded tile data of one eye
// ============================================================================

module pa_tile_store
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          pa_fill_done_if.cache fill,
          pa_store_rd_if.store  rd,
          pa_unit_dbg_if.unit   dbg
);

  // ==========================================================================
  // Debug request
  // ==========================================================================
  // Debug address: 1:0 row pair, 11:2 slot, 13:12 plane. The slot field
  // keeps its width when the cache is smaller, and its upper bits are ignored.
  localparam int unsigned DbgPlaneLsb = RP_W + DBG_SLOT_FIELD_W;

  logic                    dbg_pending;
  logic [        RP_W-1:0] dbg_pair;
  logic [      SLOT_W-1:0] dbg_slot;
  logic [             1:0] dbg_plane;
  logic                    dbg_go;
  logic                    dbg_rsp_pending;
  logic [        RP_W-1:0] dbg_rsp_pair;
  logic [      HALF_W-1:0] dbg_rsp_half;
  logic [             1:0] dbg_rsp_plane;
  logic [CACHE_HALVES-1:0] fill_half;

  assign dbg.req_ready = rst_n && !dbg_pending && !dbg_rsp_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pending <= 1'b0;
    end else if (dbg.req_valid && dbg.req_ready) begin
      dbg_pending <= 1'b1;
    end else if (dbg_go) begin
      dbg_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg.req_valid && dbg.req_ready) begin
      dbg_pair  <= dbg.req_addr[RP_W-1:0];
      dbg_slot  <= dbg.req_addr[RP_W+:SLOT_W];
      dbg_plane <= dbg.req_addr[DbgPlaneLsb+:2];
    end
  end

  if (SLOT_W < DBG_SLOT_FIELD_W) begin : g_slot_unused
    // verilator lint_off UNUSEDSIGNAL
    logic unused_slot;
    assign unused_slot = ^dbg.req_addr[RP_W+SLOT_W+:DBG_SLOT_FIELD_W-SLOT_W];
    // verilator lint_on UNUSEDSIGNAL
  end

  // The fill write keeps the bank, the debug read waits for a free clock
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_fill_half
    assign fill_half[h] = fill.wr_valid && (fill.wr_slot[SLOT_W-1] == HALF_W'(h));
  end

  assign dbg_go       = dbg_pending && !fill_half[dbg_slot[SLOT_W-1]];
  assign rd.fill_busy = fill_half;
  assign rd.block     = dbg_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_rsp_pending <= 1'b0;
    end else begin
      dbg_rsp_pending <= dbg_go;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg_go) begin
      dbg_rsp_pair  <= dbg_pair;
      dbg_rsp_half  <= dbg_slot[SLOT_W-1];
      dbg_rsp_plane <= dbg_plane;
    end
  end

  // ==========================================================================
  // Error flags
  // ==========================================================================
  logic [HALF_SLOTS-1:0] error_flag[CACHE_HALVES];

  always_ff @(posedge clk) begin
    if (fill.done_valid) begin
      error_flag[fill.done_slot[SLOT_W-1]][fill.done_slot[HALF_ADDR_W-1:0]] <= fill.done_err;
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  bank_word_t bank_rdata[NUM_CH][CACHE_HALVES][ROW_PAIRS];

  for (genvar c = 0; c < NUM_CH; c++) begin : g_plane
    for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
      for (genvar p = 0; p < ROW_PAIRS; p++) begin : g_pair
        logic       bank_dbg;
        logic       bank_en;
        half_addr_t bank_addr;
        bank_word_t bank_wdata;

        assign bank_dbg = dbg_go
            && (dbg_plane == 2'(c))
            && (dbg_slot[SLOT_W-1] == HALF_W'(h))
            && (dbg_pair == RP_W'(p));

        assign bank_en = fill_half[h] || bank_dbg || rd.bank_en[c][h][p];
        assign bank_wdata = {fill.wr_data[c][2*p+1], fill.wr_data[c][2*p]};

        always_comb begin
          if (fill_half[h]) begin
            bank_addr = fill.wr_slot[HALF_ADDR_W-1:0];
          end else if (bank_dbg) begin
            bank_addr = dbg_slot[HALF_ADDR_W-1:0];
          end else begin
            bank_addr = rd.addr[c][h][p];
          end
        end

        pa_ram_sp #(
            .DEPTH(HALF_SLOTS),
            .WIDTH(BANK_W)
        ) u_bank (
            .clk  (clk),
            .en   (bank_en),
            .we   (fill_half[h]),
            .addr (bank_addr),
            .wdata(bank_wdata),
            .rdata(bank_rdata[c][h][p])
        );

        assign rd.rdata[c][h][p] = bank_rdata[c][h][p];

        always_ff @(posedge clk) begin
          if (rd.bank_en[c][h][p] && !fill_half[h] && !bank_dbg) begin
            rd.rerr[c][h][p] <= error_flag[h][rd.addr[c][h][p]];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Debug response
  // ==========================================================================
  assign dbg.rsp_valid = dbg_rsp_pending;
  // Plane 3 does not exist and reads zero
  always_comb begin
    dbg.rsp_data = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (dbg_rsp_plane == 2'(c)) begin
        dbg.rsp_data = AXI_DATA_W'(bank_rdata[c][dbg_rsp_half][dbg_rsp_pair]);
      end
    end
  end

endmodule
