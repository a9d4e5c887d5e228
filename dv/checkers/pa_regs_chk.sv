// ============================================================================
// pa_regs_chk.sv : APB port checks for pa_regs
// ============================================================================

module pa_regs_chk
  import pa_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  write,
    input logic                  mapped
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pa_regs: pready high in reset");

  a_pready_high_out_of_reset :
  assert property (@(posedge clk) rst_n |-> pready)
  else $error("pa_regs: wait state inserted");

  // ==========================================================================
  // Transfers
  // ==========================================================================
  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("pa_regs: pslverr outside an access phase");

  a_slverr_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready |-> pslverr == !mapped)
  else $error("pa_regs: pslverr does not match the map for %h", paddr);

  a_write_only_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> mapped && pwrite && penable)
  else $error("pa_regs: write outside a mapped write access");

endmodule
