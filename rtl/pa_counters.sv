// ============================================================================
// pa_counters.sv : per-eye performance and error counters
// ============================================================================

module pa_counters
  import pa_pkg::*;
#(
    parameter logic [NUM_COUNTERS-1:0] PRESENT = '1
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic              [NUM_COUNTERS-1:0][CNT_INC_W-1:0] inc,
          pa_cnt_if.counters                                   cnt
);

  logic [CNT_W-1:0] count[NUM_COUNTERS];

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_count
    if (PRESENT[k]) begin : g_present
      logic [CNT_INC_W-1:0] inc_q;

      // Increments are registered once for timing. A clear also drops the
      // registered increment, so a clear always leaves zero behind it.
      always_ff @(posedge clk) begin
        if (!rst_n || cnt.clear) begin
          inc_q    <= '0;
          count[k] <= '0;
        end else begin
          inc_q    <= inc[k];
          count[k] <= count[k] + CNT_W'(inc_q);
        end
      end
    end else begin : g_absent
      // verilator lint_off UNUSEDSIGNAL
      // Increments of absent counters are dropped.
      logic unused_inc;
      assign unused_inc = ^inc[k];
      // verilator lint_on UNUSEDSIGNAL

      assign count[k]   = '0;
    end
  end

  // ==========================================================================
  // Readback
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt.value <= '0;
    end else begin
      cnt.value <= count[cnt.idx];
    end
  end

endmodule
