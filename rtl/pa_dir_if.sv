// ============================================================================
// pa_dir_if.sv : demand lookups and pin write-backs per half
// ============================================================================

interface pa_dir_if;
  import pa_pkg::*;
  import pa_cache_pkg::*;

  // Demand lookup, tagged with the recent-tile table entry it fills
  logic       [CACHE_HALVES-1:0]               req_valid;
  logic       [CACHE_HALVES-1:0]               req_ready;
  logic       [CACHE_HALVES-1:0][TILE_X_W-1:0] req_tx;
  logic       [CACHE_HALVES-1:0][TILE_Y_W-1:0] req_ty;
  rtt_id_t    [CACHE_HALVES-1:0]               req_id;
  seq_t       [CACHE_HALVES-1:0]               req_seq;

  // Raster position of the quad being looked up, used as replacement age
  stamp_t                                      epoch;

  // Lookup result, one per half per clock
  logic       [CACHE_HALVES-1:0]               rsp_valid;
  rtt_id_t    [CACHE_HALVES-1:0]               rsp_id;
  half_addr_t [CACHE_HALVES-1:0]               rsp_addr;
  ticket_t    [CACHE_HALVES-1:0]               rsp_ticket;
  logic       [CACHE_HALVES-1:0]               rsp_pending;

  // A demand lookup found no victim and is replaying
  logic       [CACHE_HALVES-1:0]               stalled;

  // Next fill ticket
  ticket_t                                     issued;

  // Pin write-back of an entry leaving the table
  logic       [CACHE_HALVES-1:0]               pin_valid;
  half_addr_t [CACHE_HALVES-1:0]               pin_addr;
  seq_t       [CACHE_HALVES-1:0]               pin_seq;

  modport lookup(
      output req_valid,
      input req_ready,
      output req_tx,
      output req_ty,
      output req_id,
      output req_seq,
      output epoch,
      input rsp_valid,
      input rsp_id,
      input rsp_addr,
      input rsp_ticket,
      input rsp_pending,
      input stalled,
      input issued,
      output pin_valid,
      output pin_addr,
      output pin_seq
  );

  modport dir(
      input req_valid,
      output req_ready,
      input req_tx,
      input req_ty,
      input req_id,
      input req_seq,
      input epoch,
      output rsp_valid,
      output rsp_id,
      output rsp_addr,
      output rsp_ticket,
      output rsp_pending,
      output stalled,
      output issued,
      input pin_valid,
      input pin_addr,
      input pin_seq
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_tx,
      input req_ty,
      input req_id,
      input req_seq,
      input epoch,
      input rsp_valid,
      input rsp_id,
      input rsp_addr,
      input rsp_ticket,
      input rsp_pending,
      input stalled,
      input issued,
      input pin_valid,
      input pin_addr,
      input pin_seq
  );
endinterface
