// ============================================================================
// pa_pix_if.sv : filtered quads from the sampler
// ============================================================================

interface pa_pix_if;
  import pa_pkg::*;

  logic valid;
  logic ready;
  samp_quad_t data;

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
