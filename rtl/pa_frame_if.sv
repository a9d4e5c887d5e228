// ============================================================================
// pa_frame_if.sv : per-eye frame sequencing
// ============================================================================

// flush is a one-clock pulse, issued only while no read of the eye is in
// flight. run rises the clock after flush. abort is held from the abort
// event until the next flush, and every unit drops its work while it is high.
// abort shares its name with a C library function. The generated model
// renames it, so the warning is waived.
// verilator lint_off SYMRSVDWORD
interface pa_frame_if;
  import pa_pkg::*;

  // Frame controller outputs
  logic                   flush;
  logic                   run;
  logic                   abort;
  logic [FRAME_NUM_W-1:0] frame;
  logic [SLICE_W-1:0]     slices_latched;

  // Unit status
  logic                   rd_busy;
  logic [SLICE_W-1:0]     coord_slice;
  logic                   coord_done;

  modport ctrl(
      output flush,
      output run,
      output abort,
      output frame,
      output slices_latched,
      input  rd_busy,
      input  coord_slice,
      input  coord_done
  );

  modport unit(
      input flush,
      input run,
      input abort,
      input frame
  );

  modport coord(
      input  flush,
      input  run,
      input  abort,
      input  frame,
      input  slices_latched,
      output coord_slice,
      output coord_done
  );

  modport reader(
      input  flush,
      input  run,
      input  abort,
      input  frame,
      output rd_busy
  );
endinterface
// verilator lint_on SYMRSVDWORD
