// ============================================================================
// pa_tile_dir_pkg.sv : request and readback types of the directory halves
// ============================================================================

package pa_tile_dir_pkg;
  import pa_pkg::*;
  import pa_cache_pkg::*;

  typedef enum logic [1:0] {
    REQ_DEMAND   = 2'd0,
    REQ_PREFETCH = 2'd1,
    REQ_DEBUG    = 2'd2
  } req_kind_e;

  // One lookup, prefetch or debug read in the pipeline of a half
  typedef struct packed {
    req_kind_e           kind;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    set_t                set;
    seq_t                seq;
    rtt_id_t             id;
    way_t                way;
  } dir_req_t;

  // Directory entry readback fields
  typedef struct packed {
    logic [AXI_DATA_W-61-1:0] zero;
    logic                     prefetched;
    logic                     held;
    logic                     pin_valid;
    seq_t                     pin;
    ticket_t                  ticket;
    logic [TILE_Y_W-1:0]      ty;
    logic [TILE_X_W-1:0]      tx;
    slot_state_e              state;
  } dir_readback_t;

  function automatic seq_t newer(seq_t a, seq_t b);
    return (a > b) ? a : b;
  endfunction

endpackage
