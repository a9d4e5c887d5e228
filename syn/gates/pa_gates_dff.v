// ============================================================================
// pa_gates_dff.v : ASAP7 flop model for the Verilator window case
// ============================================================================

// The window case takes this model in place of the platform's, whose
// altos_dff UDP behind the $setuphold delayed nets Verilator 5.052 simulates
// wrongly in the reduced netlist. DFFHQx4 is the only flop that synthesis
// uses, and its liberty function is a rising-edge D flop with Q = IQ.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
