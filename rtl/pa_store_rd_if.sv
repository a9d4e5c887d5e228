// ============================================================================
// pa_store_rd_if.sv : sampler read port of the tile store
// ============================================================================

interface pa_store_rd_if;
  import pa_pkg::*;
  import pa_cache_pkg::*;

  // Bank reads, [plane][half][row pair]
  logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] bank_en;
  half_addr_t [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] addr;

  // Read data one clock later, with the error flag of each word's slot
  bank_word_t [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] rdata;
  logic       [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] rerr;

  // Banks taken this clock by a fill write or a debug read
  logic       [CACHE_HALVES-1:0]                                  fill_busy;
  logic                                                           block;

  modport sampler(
      output bank_en,
      output addr,
      input rdata,
      input rerr,
      input fill_busy,
      input block
  );

  modport store(
      input bank_en,
      input addr,
      output rdata,
      output rerr,
      output fill_busy,
      output block
  );

  modport mon(input bank_en, input addr, input rdata, input rerr, input fill_busy, input block);
endinterface
