// ============================================================================
// pa_fill_done_if.sv : decoded tile write and ticket completion
// ============================================================================

// The store write has no backpressure. Completion follows its own store
// write by at least one clock, in strictly consecutive ticket order.
interface pa_fill_done_if;
  import pa_pkg::*;

  // Store write
  logic                wr_valid;
  logic [SLOT_W-1:0]   wr_slot;
  tile_data_t          wr_data;

  // Ticket completion
  logic                done_valid;
  logic [TICKET_W-1:0] done_ticket;
  logic [SLOT_W-1:0]   done_slot;
  logic                done_err;

  modport fill(
      output wr_valid,
      output wr_slot,
      output wr_data,
      output done_valid,
      output done_ticket,
      output done_slot,
      output done_err
  );

  modport cache(
      input wr_valid,
      input wr_slot,
      input wr_data,
      input done_valid,
      input done_ticket,
      input done_slot,
      input done_err
  );
endinterface
