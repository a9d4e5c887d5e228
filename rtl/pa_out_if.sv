// ============================================================================
// pa_out_if.sv : composited quads into the output FIFO
// ============================================================================

interface pa_out_if;
  import pa_pkg::*;

  logic valid;
  logic ready;
  out_quad_t data;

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
