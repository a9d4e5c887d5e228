// ============================================================================
// pa_fifo.sv : synchronous first-word fall-through FIFO
// ============================================================================

module pa_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseRam = DEPTH * WIDTH > FlopLimit;
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  typedef logic [AddrWidth-1:0] address_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic address_t advance(address_t pointer);
    return (pointer == address_t'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  logic     push;
  logic     pop;
  address_t write_pointer;
  address_t read_pointer;

  // A word offered during flush or reset is not taken.
  assign in_ready = rst_n && !flush && (count != count_t'(DEPTH));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count <= '0;
    end else begin
      count <= count + count_t'(push) - count_t'(pop);
    end
  end

  // ==========================================================================
  // Flop storage
  // ==========================================================================
  if (!UseRam) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    assign out_valid = count != '0;
    assign out_data  = mem[read_pointer];

    always_ff @(posedge clk) begin
      if (push) begin
        mem[write_pointer] <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        write_pointer <= '0;
        read_pointer  <= '0;
      end else begin
        if (push) begin
          write_pointer <= advance(write_pointer);
        end
        if (pop) begin
          read_pointer <= advance(read_pointer);
        end
      end
    end

    // ========================================================================
    // RAM storage with output prefetch
    // ========================================================================
  end else begin : g_ram
    // Words reach the two-entry prefetch buffer either from the RAM, one
    // clock after the read, or straight from the input when no word is
    // ahead of them in the RAM or in flight. A word in flight is also
    // shown at the output while the buffer is empty, which keeps out_valid
    // equal to count != 0 and the latency equal to the flop FIFO.
    logic   [WIDTH-1:0] ram_rdata;
    logic   [WIDTH-1:0] prefetch_data      [2];
    logic               prefetch_head;
    logic   [      1:0] prefetch_count;
    logic   [      1:0] prefetch_after_pop;
    logic               prefetch_empty;
    logic               pop_in_flight;
    logic               arrival;
    count_t             ram_count;
    logic               read_in_flight;
    logic               bypass;
    logic               ram_write;
    logic               ram_read;
    logic               prefetch_write;
    logic   [WIDTH-1:0] prefetch_wdata;
    logic               prefetch_slot;

    assign prefetch_empty = prefetch_count == 2'd0;
    assign out_valid = !prefetch_empty || read_in_flight;
    assign out_data = prefetch_empty ? ram_rdata : prefetch_data[prefetch_head];
    assign pop_in_flight = pop && prefetch_empty;
    assign arrival = read_in_flight && !pop_in_flight;
    assign prefetch_after_pop = prefetch_count - 2'(pop && !prefetch_empty);

    assign bypass = push && (ram_count == '0) && !arrival && (prefetch_after_pop != 2'd2);
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count != '0) && (prefetch_after_pop + 2'(arrival) <= 2'd1);

    assign prefetch_write = arrival || bypass;
    assign prefetch_wdata = arrival ? ram_rdata : in_data;
    assign prefetch_slot = prefetch_head + prefetch_count[0];

    pa_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write),
        .waddr(write_pointer),
        .wdata(in_data),
        .re   (ram_read),
        .raddr(read_pointer),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        write_pointer  <= '0;
        read_pointer   <= '0;
        ram_count      <= '0;
        read_in_flight <= 1'b0;
        prefetch_head  <= 1'b0;
        prefetch_count <= 2'd0;
      end else begin
        if (ram_write) begin
          write_pointer <= advance(write_pointer);
        end
        if (ram_read) begin
          read_pointer <= advance(read_pointer);
        end
        ram_count      <= ram_count + count_t'(ram_write) - count_t'(ram_read);
        read_in_flight <= ram_read;
        prefetch_head  <= prefetch_head ^ (pop && !prefetch_empty);
        prefetch_count <= prefetch_after_pop + 2'(prefetch_write);
      end
    end

    always_ff @(posedge clk) begin
      if (prefetch_write) begin
        prefetch_data[prefetch_slot] <= prefetch_wdata;
      end
    end
  end

endmodule
