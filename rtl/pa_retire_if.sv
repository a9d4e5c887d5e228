// ============================================================================
// pa_retire_if.sv : quad retire count from sampler to directory
// ============================================================================

interface pa_retire_if;
  import pa_pkg::*;

  // Quads of the frame whose last record has read the store
  logic [QUAD_SEQ_W-1:0] retired;

  // Next fill ticket of the directory
  logic [  TICKET_W-1:0] issued;

  modport sampler(output retired, input issued);

  modport dir(input retired, output issued);

  modport mon(input retired, input issued);
endinterface
