// ============================================================================
// pa_disp_if.sv : display timing to the output FIFOs
// ============================================================================

// Display clock domain. frame_start marks the first clock of the first
// blanking line, and frame_num changes with it.
interface pa_disp_if;
  import pa_pkg::*;

  logic                   running;
  logic                   frame_start;
  logic [FRAME_NUM_W-1:0] frame_num;
  logic                   active;
  logic                   sof;
  logic                   sol;
  logic                   eol;

  modport timing(
      output running,
      output frame_start,
      output frame_num,
      output active,
      output sof,
      output sol,
      output eol
  );

  modport sink(
      input running,
      input frame_start,
      input frame_num,
      input active,
      input sof,
      input sol,
      input eol
  );
endinterface
