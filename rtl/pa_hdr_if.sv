// ============================================================================
// pa_hdr_if.sv : header lookups between fill ring and header cache
// ============================================================================

// Every lookup gets exactly one result, in any order. Results have no
// backpressure.
interface pa_hdr_if;
  import pa_pkg::*;

  localparam int unsigned EntryWidth = $clog2(FILL_RING_ENTRIES);

  // Lookup
  logic                       lk_valid;
  logic                       lk_ready;
  logic      [EntryWidth-1:0] lk_entry;
  logic      [  TILE_X_W-1:0] lk_tx;
  logic      [  TILE_Y_W-1:0] lk_ty;

  // Result
  logic                       res_valid;
  logic      [EntryWidth-1:0] res_entry;
  tile_hdr_t                  res_hdr;
  logic                       res_err;

  modport ring(
      output lk_valid,
      input lk_ready,
      output lk_entry,
      output lk_tx,
      output lk_ty,
      input res_valid,
      input res_entry,
      input res_hdr,
      input res_err
  );

  modport cache(
      input lk_valid,
      output lk_ready,
      input lk_entry,
      input lk_tx,
      input lk_ty,
      output res_valid,
      output res_entry,
      output res_hdr,
      output res_err
  );

  modport mon(
      input lk_valid,
      input lk_ready,
      input lk_entry,
      input lk_tx,
      input lk_ty,
      input res_valid,
      input res_entry,
      input res_hdr,
      input res_err
  );
endinterface
