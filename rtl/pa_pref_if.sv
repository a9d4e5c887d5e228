// ============================================================================
// pa_pref_if.sv : prefetch lookups and header prefetches
// ============================================================================

// One tile lookup per directory half and one header prefetch per clock.
// Half h takes tiles whose column parity is h.
interface pa_pref_if;
  import pa_pkg::*;

  // Tile prefetch, per directory half
  logic [CACHE_HALVES-1:0]                 tile_valid;
  logic [CACHE_HALVES-1:0]                 tile_ready;
  logic [CACHE_HALVES-1:0][TILE_X_W-1:0]   tile_tx;
  logic [CACHE_HALVES-1:0][TILE_Y_W-1:0]   tile_ty;

  // Prefetch dropped by the directory for lack of a way or room, per half
  logic [CACHE_HALVES-1:0]                 tile_drop;
  logic [CACHE_HALVES-1:0][TILE_X_W-1:0]   drop_tx;
  logic [CACHE_HALVES-1:0][TILE_Y_W-1:0]   drop_ty;
  logic [CACHE_HALVES-1:0][QUAD_SEQ_W-1:0] drop_seq;

  // Header sector prefetch, named by any tile of the sector
  logic                                    hdr_valid;
  logic                                    hdr_ready;
  logic [TILE_X_W-1:0]                     hdr_tx;
  logic [TILE_Y_W-1:0]                     hdr_ty;

  modport gen(
      output tile_valid,
      input  tile_ready,
      output tile_tx,
      output tile_ty,
      input  tile_drop,
      input  drop_tx,
      input  drop_ty,
      input  drop_seq,
      output hdr_valid,
      input  hdr_ready,
      output hdr_tx,
      output hdr_ty
  );

  modport dir(
      input  tile_valid,
      output tile_ready,
      input  tile_tx,
      input  tile_ty,
      output tile_drop,
      output drop_tx,
      output drop_ty,
      output drop_seq
  );

  modport hdr(
      input  hdr_valid,
      output hdr_ready,
      input  hdr_tx,
      input  hdr_ty
  );
endinterface
