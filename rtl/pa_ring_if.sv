// ============================================================================
// pa_ring_if.sv : fill ring head and beat reads for the decoder
// ============================================================================

// The decoder reads the beats of the head entry (data one clock after rd_en)
// and pops it with its last read. Only a complete head is offered.
interface pa_ring_if;
  import pa_pkg::*;

  localparam int unsigned BeatWidth = $clog2(SECTORS_PER_TILE);

  // Head entry
  logic                       head_valid;
  tile_hdr_t                  head_hdr;
  logic                       head_hdr_err;
  logic                       head_rd_err;
  logic      [    SLOT_W-1:0] head_slot;
  logic                       head_pop;

  // Beat read
  logic                       rd_en;
  logic      [ BeatWidth-1:0] rd_beat;
  logic      [AXI_DATA_W-1:0] rd_data;

  modport ring(
      output head_valid,
      output head_hdr,
      output head_hdr_err,
      output head_rd_err,
      output head_slot,
      input head_pop,
      input rd_en,
      input rd_beat,
      output rd_data
  );

  modport dec(
      input head_valid,
      input head_hdr,
      input head_hdr_err,
      input head_rd_err,
      input head_slot,
      output head_pop,
      output rd_en,
      output rd_beat,
      input rd_data
  );

  modport mon(
      input head_valid,
      input head_hdr,
      input head_hdr_err,
      input head_rd_err,
      input head_slot,
      input head_pop,
      input rd_en,
      input rd_beat,
      input rd_data
  );
endinterface
