// ============================================================================
// pa_cnt_if.sv : counter readback of one eye
// ============================================================================

// value is registered and follows idx by one clock.
interface pa_cnt_if;
  import pa_pkg::*;

  logic [CNT_IDX_W-1:0] idx;
  logic [CNT_W-1:0]     value;
  logic                 clear;

  modport regs(
      output idx,
      input  value,
      output clear
  );

  modport counters(
      input  idx,
      output value,
      input  clear
  );
endinterface
