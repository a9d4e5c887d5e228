// ============================================================================
// pa_layer_if.sv : head-locked layer quads into the compositor
// ============================================================================

// Each layer delivers only the quads inside its rectangle, in raster order.
// A quad of a failed row arrives transparent with err set.
interface pa_layer_if;
  import pa_pkg::*;

  logic [NUM_LAYERS-1:0]                     valid;
  logic [NUM_LAYERS-1:0]                     ready;
  rgba_t [NUM_LAYERS-1:0][QUAD_PIX-1:0]      data;
  logic [NUM_LAYERS-1:0]                     err;

  modport src(
      output valid,
      input  ready,
      output data,
      output err
  );

  modport dst(
      input  valid,
      output ready,
      input  data,
      input  err
  );
endinterface
