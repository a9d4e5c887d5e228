// ============================================================================
// tb_gates_dff.sv : window-case flop model against the platform's
// ============================================================================

`timescale 1ns / 10ps
module tb_gates_dff;

  localparam int unsigned Cycles = 4000;

  logic clk;
  logic d;
  wire  q_model;
  wire  q_platform;
  int   errors;
  int   checks;

  pa_gates_dff_model u_model (
      .Q  (q_model),
      .D  (d),
      .CLK(clk)
  );

  DFFHQx4_ASAP7_75t_R u_platform (
      .Q  (q_platform),
      .D  (d),
      .CLK(clk)
  );

  // D moves at a random point of each cycle, away from the rising edge
  initial begin
    clk    = 1'b0;
    d      = 1'b0;
    errors = 0;
    checks = 0;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      #(1 + $urandom_range(3));
      d = $urandom_range(1);
      #(5 - 1);
      clk = 1'b1;
      #1;
      if (cycle > 0) begin
        checks++;
        if (q_model !== q_platform || q_model !== d) begin
          errors++;
          if (errors <= 10) begin
            $display("DFF mismatch cycle %0d d %b model %b platform %b", cycle, d, q_model,
                     q_platform);
          end
        end
      end
      #4;
      clk = 1'b0;
    end
    $display("DFF %s %0d checks %0d errors", errors == 0 ? "PASS" : "FAIL", checks, errors);
    $finish;
  end

endmodule
