// ============================================================================
// pa_ram_1r1w.sv : single-clock 1R1W RAM wrapper
// ============================================================================

module pa_ram_1r1w #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 420
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  // Both ports of the dual-clock array on one clock. A read of the address
  // written in the same cycle returns the old word.
  pa_ram_dc #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wclk (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .rclk (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

endmodule
