// ============================================================================
// pa_rec_if.sv : quad records from lookup to sampler
// ============================================================================

interface pa_rec_if;
  import pa_pkg::*;
  import pa_cache_pkg::*;

  logic      valid;
  logic      ready;
  quad_rec_t data;

  modport src(output valid, input ready, output data);

  modport dst(input valid, output ready, input data);

  modport mon(input valid, input ready, input data);
endinterface
