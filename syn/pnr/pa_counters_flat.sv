// ============================================================================
// pa_counters_flat.sv : flat-port wrapper of the event counters for layout
// ============================================================================

module pa_counters_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Increments and readback
    // ========================================================================
    input  logic [NUM_COUNTERS-1:0][CNT_INC_W-1:0] inc,
    input  logic [   CNT_IDX_W-1:0]                cnt_idx,
    output logic [       CNT_W-1:0]                cnt_value,
    input  logic                                   cnt_clear
);

  pa_cnt_if cnt ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign cnt.idx   = cnt_idx;
  assign cnt.clear = cnt_clear;
  assign cnt_value = cnt.value;

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Every counter is kept, which is the largest configuration of the unit.
  pa_counters u_counters (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .inc  (inc),
      .cnt  (cnt)
  );

endmodule
