// ============================================================================
// pa_tile_store_flat.sv : flat-port wrapper of the tile store for layout
// ============================================================================

module pa_tile_store_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Fill writes
    // ========================================================================
    input logic                      fill_wr_valid,
    input logic       [  SLOT_W-1:0] fill_wr_slot,
    input tile_data_t                fill_wr_data,
    input logic                      fill_done_valid,
    input logic       [TICKET_W-1:0] fill_done_ticket,
    input logic       [  SLOT_W-1:0] fill_done_slot,
    input logic                      fill_done_err,

    // ========================================================================
    // Sampler reads
    // ========================================================================
    input  logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_bank_en,
    input  half_addr_t [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_addr,
    output bank_word_t [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_rdata,
    output logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] store_rerr,
    output logic       [CACHE_HALVES-1:0]                                  store_fill_busy,
    output logic                                                           store_block,

    // ========================================================================
    // Debug reads
    // ========================================================================
    input  logic                       dbg_req_valid,
    output logic                       dbg_req_ready,
    input  logic [UNIT_DBG_ADDR_W-1:0] dbg_req_addr,
    output logic                       dbg_rsp_valid,
    output logic [     AXI_DATA_W-1:0] dbg_rsp_data
);

  pa_fill_done_if fill ();
  pa_store_rd_if store ();
  pa_unit_dbg_if dbg ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign fill.wr_valid    = fill_wr_valid;
  assign fill.wr_slot     = fill_wr_slot;
  assign fill.wr_data     = fill_wr_data;
  assign fill.done_valid  = fill_done_valid;
  assign fill.done_ticket = fill_done_ticket;
  assign fill.done_slot   = fill_done_slot;
  assign fill.done_err    = fill_done_err;

  assign store.bank_en    = store_bank_en;
  assign store.addr       = store_addr;
  assign store_rdata      = store.rdata;
  assign store_rerr       = store.rerr;
  assign store_fill_busy  = store.fill_busy;
  assign store_block      = store.block;

  assign dbg.req_valid    = dbg_req_valid;
  assign dbg.req_addr     = dbg_req_addr;
  assign dbg_req_ready    = dbg.req_ready;
  assign dbg_rsp_valid    = dbg.rsp_valid;
  assign dbg_rsp_data     = dbg.rsp_data;

  // ==========================================================================
  // Tile store
  // ==========================================================================
  pa_tile_store u_store (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .fill (fill),
      .rd   (store),
      .dbg  (dbg)
  );

endmodule
