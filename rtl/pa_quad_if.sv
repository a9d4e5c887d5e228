// ============================================================================
// pa_quad_if.sv : output quads with channel coordinates
// ============================================================================

interface pa_quad_if;
  import pa_pkg::*;

  logic valid;
  logic ready;
  quad_coord_t data;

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
