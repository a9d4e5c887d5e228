// ============================================================================
// pa_pass_if.sv : lookup passes from window stage to table stage
// ============================================================================

interface pa_pass_if;
  import pa_pkg::*;
  import pa_cache_pkg::*;

  logic  valid;
  logic  ready;
  pass_t data;

  modport src(output valid, input ready, output data);

  modport dst(input valid, output ready, input data);

  modport mon(input valid, input ready, input data);
endinterface
