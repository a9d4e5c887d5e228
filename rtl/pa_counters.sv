// ============================================================================
// pa_counters.sv : per-eye performance and error counters
// ============================================================================

module pa_counters
  import pa_pkg::*;
#(
    parameter logic [NUM_COUNTERS-1:0] PRESENT   = '1,
    parameter logic [NUM_COUNTERS-1:0] QUAD_STEP = '0
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic              [NUM_COUNTERS-1:0] inc,
          pa_cnt_if.counters                    cnt
);

  logic [NUM_COUNTERS-1:0] inc_q;
  logic [       CNT_W-1:0] count [NUM_COUNTERS];

  // Increments are registered once for timing. A clear also drops the
  // registered increments, so a clear always leaves zero behind it.
  always_ff @(posedge clk) begin
    if (!rst_n || cnt.clear) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc & PRESENT;
    end
  end

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_count
    if (PRESENT[k]) begin : g_present
      localparam logic [CNT_W-1:0] Step = QUAD_STEP[k] ? QUAD_PIX : 1;

      always_ff @(posedge clk) begin
        if (!rst_n || cnt.clear) begin
          count[k] <= '0;
        end else if (inc_q[k]) begin
          count[k] <= count[k] + Step;
        end
      end
    end else begin : g_absent
      assign count[k] = '0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Increments of absent counters are masked to zero.
  logic unused_inc;
  assign unused_inc = ^(inc_q & ~PRESENT);
  // verilator lint_on UNUSEDSIGNAL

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
