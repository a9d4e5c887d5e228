// ============================================================================
// pa_ram_read_hold.sv : macro row select and read-hold register
// ============================================================================

module pa_ram_read_hold
  import pa_ram_pkg::*;
#(
    parameter int unsigned ROWS      = 1,
    parameter int unsigned ROW_WIDTH = 64,
    parameter int unsigned WIDTH     = 64
) (
    input  logic                         clk,
    input  logic                         read,
    input  logic [index_width(ROWS)-1:0] row,
    input  logic [        ROW_WIDTH-1:0] row_rdata[ROWS],
    output logic [            WIDTH-1:0] rdata
);

  logic [index_width(ROWS)-1:0] read_row;
  logic                         read_pending;
  logic [            WIDTH-1:0] rdata_hold;

  // A macro output is valid only in the clock after a read, so the word is
  // held here until the next read. read_pending has no reset because it is
  // rewritten from read on every clock. It is known after the first clock
  // of reset, and rdata is undefined until the first read on the flop path
  // as well.
  always_ff @(posedge clk) begin
    read_pending <= read;
    if (read) begin
      read_row <= row;
    end
    rdata_hold <= rdata;
  end

  assign rdata = read_pending ? row_rdata[read_row][WIDTH-1:0] : rdata_hold;

endmodule
