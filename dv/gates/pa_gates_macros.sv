// ============================================================================
// pa_gates_macros.sv : RAM macro models pessimistic for X
// ============================================================================

// These follow the models of the unit tests for known controls. An unknown
// enable, or an unknown address bit, may write, so every row it could select
// takes X wherever its bits could change. A read with an unknown enable
// returns X. Plain if statements would skip such a write and hide an
// unknown the netlist really has.

// ============================================================================
// Single-port fakeram
// ============================================================================
`define PA_GATES_SP(NAME, DEPTH, WIDTH) \
module NAME ( \
    output logic [WIDTH-1:0] rd_out, \
    input logic [$clog2(DEPTH)-1:0] addr_in, \
    input logic we_in, \
    input logic [WIDTH-1:0] wd_in, \
    input logic clk, \
    input logic ce_in \
); \
  localparam int ADDR_BITS = $clog2(DEPTH); \
  logic [WIDTH-1:0] mem[DEPTH]; \
  always @(posedge clk) begin \
    rd_out <= ce_in === 1'b1 ? mem[addr_in] : 'x; \
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin \
      mem[addr_in] <= wd_in; \
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin \
      for (int row = 0; row < DEPTH; row++) begin \
        if (pa_gates_may_select(ADDR_BITS'(row), addr_in)) begin \
          mem[row] <= pa_gates_merge(mem[row], wd_in); \
        end \
      end \
    end \
  end \
  function automatic logic pa_gates_may_select(input logic [ADDR_BITS-1:0] row, \
                                               input logic [ADDR_BITS-1:0] address); \
    for (int bit_index = 0; bit_index < ADDR_BITS; bit_index++) begin \
      if (address[bit_index] !== 1'bx && address[bit_index] !== 1'bz && \
          address[bit_index] !== row[bit_index]) return 1'b0; \
    end \
    return 1'b1; \
  endfunction \
  function automatic logic [WIDTH-1:0] pa_gates_merge(input logic [WIDTH-1:0] old_value, \
                                                      input logic [WIDTH-1:0] new_value); \
    return old_value ^ ((old_value ^ new_value) & {WIDTH{1'bx}}); \
  endfunction \
endmodule

`PA_GATES_SP(fakeram7_2048x39, 2048, 39)
`PA_GATES_SP(fakeram7_256x256, 256, 256)
`PA_GATES_SP(fakeram7_64x256, 64, 256)
`PA_GATES_SP(fakeram_256x128, 256, 128)
`PA_GATES_SP(fakeram_256x64, 256, 64)
`PA_GATES_SP(fakeram7_128x64, 128, 64)
`PA_GATES_SP(fakeram7_256x34, 256, 34)
`PA_GATES_SP(fakeram7_256x32, 256, 32)
`PA_GATES_SP(fakeram_512x8, 512, 8)
`PA_GATES_SP(fakeram_32x46, 32, 46)
`PA_GATES_SP(fakeram7_64x28, 64, 28)
`PA_GATES_SP(fakeram7_64x25, 64, 25)
`PA_GATES_SP(fakeram_64x22, 64, 22)
`PA_GATES_SP(fakeram7_64x21, 64, 21)
`PA_GATES_SP(fakeram_64x20, 64, 20)

// ============================================================================
// 1R1W fakeregfile
// ============================================================================
`define PA_GATES_RF(NAME, DEPTH, WIDTH) \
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
  localparam int ADDR_BITS = $clog2(DEPTH); \
  logic [WIDTH-1:0] mem[DEPTH]; \
  always @(posedge wclk) begin \
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin \
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in); \
    end else if (wen_in !== 1'b0) begin \
      for (int row = 0; row < DEPTH; row++) begin \
        if (pa_gates_may_select(ADDR_BITS'(row), waddr_in)) begin \
          mem[row] <= pa_gates_merge(mem[row], (wdata_in & wmask_in) | (mem[row] & ~wmask_in)); \
        end \
      end \
    end \
  end \
  always @(posedge rclk) begin \
    rdata_out <= ren_in === 1'b1 ? mem[raddr_in] : 'x; \
  end \
  function automatic logic pa_gates_may_select(input logic [ADDR_BITS-1:0] row, \
                                               input logic [ADDR_BITS-1:0] address); \
    for (int bit_index = 0; bit_index < ADDR_BITS; bit_index++) begin \
      if (address[bit_index] !== 1'bx && address[bit_index] !== 1'bz && \
          address[bit_index] !== row[bit_index]) return 1'b0; \
    end \
    return 1'b1; \
  endfunction \
  function automatic logic [WIDTH-1:0] pa_gates_merge(input logic [WIDTH-1:0] old_value, \
                                                      input logic [WIDTH-1:0] new_value); \
    return old_value ^ ((old_value ^ new_value) & {WIDTH{1'bx}}); \
  endfunction \
endmodule

`PA_GATES_RF(fakeregfile_128x64, 128, 64)
`PA_GATES_RF(fakeregfile_64x64, 64, 64)
`PA_GATES_RF(fakeregfile_32x46, 32, 46)
