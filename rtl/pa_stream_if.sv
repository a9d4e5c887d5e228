// ============================================================================
// pa_stream_if.sv : pixel stream of one eye to its panel
// ============================================================================

interface pa_stream_if;
  import pa_pkg::*;

  logic                          valid;
  rgb_t [QUAD_PIX-1:0]           data;
  logic                          sof;
  logic                          sol;
  logic                          eol;

  modport src(
      output valid,
      output data,
      output sof,
      output sol,
      output eol
  );

  modport dst(
      input valid,
      input data,
      input sof,
      input sol,
      input eol
  );
endinterface
