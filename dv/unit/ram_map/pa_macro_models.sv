// ============================================================================
// pa_macro_models.sv : behavioural ASAP7 RAM macro models for tests
// ============================================================================

// The output of a macro is undefined after a clock without a read, so the
// models drive X there to catch a wrapper that uses it.

// ============================================================================
// Single-port fakeram
// ============================================================================
`define PA_SP_MODEL(NAME, DEPTH, WIDTH) \
module NAME ( \
    output logic [WIDTH-1:0] rd_out, \
    input logic [$clog2(DEPTH)-1:0] addr_in, \
    input logic we_in, \
    input logic [WIDTH-1:0] wd_in, \
    input logic clk, \
    input logic ce_in \
); \
  logic [WIDTH-1:0] mem[DEPTH]; \
  always_ff @(posedge clk) begin \
    if (ce_in) begin \
      if (we_in) mem[addr_in] <= wd_in; \
      rd_out <= mem[addr_in]; \
    end else begin \
      rd_out <= 'x; \
    end \
  end \
endmodule

`PA_SP_MODEL(fakeram7_2048x39, 2048, 39)
`PA_SP_MODEL(fakeram7_256x256, 256, 256)
`PA_SP_MODEL(fakeram7_64x256, 64, 256)
`PA_SP_MODEL(fakeram_256x128, 256, 128)
`PA_SP_MODEL(fakeram_256x64, 256, 64)
`PA_SP_MODEL(fakeram7_128x64, 128, 64)
`PA_SP_MODEL(fakeram7_256x34, 256, 34)
`PA_SP_MODEL(fakeram7_256x32, 256, 32)
`PA_SP_MODEL(fakeram_512x8, 512, 8)
`PA_SP_MODEL(fakeram_32x46, 32, 46)
`PA_SP_MODEL(fakeram7_64x28, 64, 28)
`PA_SP_MODEL(fakeram7_64x25, 64, 25)
`PA_SP_MODEL(fakeram_64x22, 64, 22)
`PA_SP_MODEL(fakeram7_64x21, 64, 21)
`PA_SP_MODEL(fakeram_64x20, 64, 20)

// ============================================================================
// 1R1W fakeregfile
// ============================================================================
`define PA_RF_MODEL(NAME, DEPTH, WIDTH) \
module NAME ( \
    output logic [WIDTH-1:0] rdata_out, \
    input logic [$clog2(DEPTH)-1:0] raddr_in, \
    input logic ren_in, \
    input logic [WIDTH-1:0] wdata_in, \
    input logic [$clog2(DEPTH)-1:0] waddr_in, \
    input logic wen_in, \
    input logic [WIDTH-1:0] wmask_in, \
    input logic rclk, \
    input logic wclk \
); \
  logic [WIDTH-1:0] mem[DEPTH]; \
  always_ff @(posedge wclk) begin \
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in); \
  end \
  always_ff @(posedge rclk) begin \
    if (ren_in) rdata_out <= mem[raddr_in]; \
    else rdata_out <= 'x; \
  end \
endmodule

`PA_RF_MODEL(fakeregfile_128x64, 128, 64)
`PA_RF_MODEL(fakeregfile_64x64, 64, 64)
`PA_RF_MODEL(fakeregfile_32x46, 32, 46)
