// ============================================================================
// pa_gates_axi.sv : in-order AXI read responder for the reset test
// ============================================================================

// Every input is sampled and every output driven at the falling clock edge,
// so that the bench never races the netlist's flops at the rising edge. With
// arready high, a request seen at the falling edge is taken at the next rising
// edge, and likewise a beat with rready high.
module pa_gates_axi #(
    parameter int LATENCY = 20,
    parameter int DEPTH   = 128
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [ 39:0] araddr,
    input  logic [  5:0] arid,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [255:0] rdata,
    output logic [  5:0] rid,
    output logic [  1:0] rresp,
    output logic         rlast,
    output int           requests,
    output int           beats,
    output int           overflows
);

  logic [5:0] queue_id    [DEPTH];
  logic [7:0] queue_len   [DEPTH];
  int         queue_due   [DEPTH];
  int         head;
  int         tail;
  int         count;
  int         beat;
  int         cycle;
  logic       rready_seen;

  initial begin
    arready     = 1'b0;
    rvalid      = 1'b0;
    rdata       = '0;
    rid         = '0;
    rresp       = 2'b00;
    rlast       = 1'b0;
    head        = 0;
    tail        = 0;
    count       = 0;
    beat        = 0;
    cycle       = 0;
    requests    = 0;
    beats       = 0;
    overflows   = 0;
    rready_seen = 1'b0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n !== 1'b1) begin
      arready = 1'b0;
      rvalid  = 1'b0;
      rlast   = 1'b0;
      head    = 0;
      tail    = 0;
      count   = 0;
      beat    = 0;
    end else begin
      // Beat taken at the rising edge just passed
      if (rvalid && rready_seen) begin
        beats = beats + 1;
        if (rlast) begin
          head  = (head + 1) % DEPTH;
          count = count - 1;
          beat  = 0;
        end else begin
          beat = beat + 1;
        end
      end

      // Request for the next rising edge
      if (arready && arvalid === 1'b1) begin
        if (count == DEPTH) begin
          overflows = overflows + 1;
        end else begin
          queue_id[tail]  = arid;
          queue_len[tail] = arlen;
          queue_due[tail] = cycle + LATENCY;
          tail            = (tail + 1) % DEPTH;
          count           = count + 1;
          requests        = requests + 1;
        end
      end
      arready = 1'b1;

      // Beat for the next rising edge
      rvalid = count > 0 && cycle >= queue_due[head];
      rid    = count > 0 ? queue_id[head] : '0;
      rlast  = count > 0 && beat == int'(queue_len[head]);
      rresp  = 2'b00;
      rdata  = '0;
    end
    rready_seen = rready === 1'b1;
  end

endmodule
