// ============================================================================
// pa_fill_req_if.sv : tile fill requests in ticket order
// ============================================================================

// Requests leave in strictly consecutive ticket order, both halves merged.
interface pa_fill_req_if;
  import pa_pkg::*;

  logic valid;
  logic ready;
  fill_req_t data;

  modport src(
      output valid,
      input  ready,
      output data
  );

  modport dst(
      input  valid,
      output ready,
      input  data
  );

  modport mon(
      input valid,
      input ready,
      input data
  );
endinterface
