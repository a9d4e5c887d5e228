// ============================================================================
// pa_scan_fifo.sv : probe box FIFO and walk credit
// ============================================================================

module pa_scan_fifo
  import pa_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                issue_probe,
    output logic                credit_ok,
    input  logic                box_done,
    input  logic                box_empty,
    input  logic                box_prev_valid,
    input  logic [TILE_X_W-1:0] box_tx0,
    input  logic [TILE_X_W-1:0] box_tx1,
    input  logic [TILE_Y_W-1:0] box_ty0,
    input  logic [TILE_Y_W-1:0] box_ty1,
    input  logic [TILE_X_W-1:0] box_ptx0,
    input  logic [TILE_X_W-1:0] box_ptx1,
    input  logic [TILE_Y_W-1:0] box_pty0,
    input  logic [TILE_Y_W-1:0] box_pty1,
    input  logic [ OUT_Y_W-1:0] box_y,
    input  logic [ PROBE_W-1:0] box_k,
    output logic                out_valid,
    input  logic                out_ready,
    output logic                out_prev_valid,
    output logic [TILE_X_W-1:0] out_tx0,
    output logic [TILE_X_W-1:0] out_tx1,
    output logic [TILE_Y_W-1:0] out_ty0,
    output logic [TILE_Y_W-1:0] out_ty1,
    output logic [TILE_X_W-1:0] out_ptx0,
    output logic [TILE_X_W-1:0] out_ptx1,
    output logic [TILE_Y_W-1:0] out_pty0,
    output logic [TILE_Y_W-1:0] out_pty1,
    output logic [ OUT_Y_W-1:0] out_y,
    output logic [ PROBE_W-1:0] out_k
);

  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned RecordW = 1 + 4 * TILE_X_W + 4 * TILE_Y_W + OUT_Y_W + PROBE_W;

  // ==========================================================================
  // Walk credit
  // ==========================================================================
  // Probes in the box pipeline and in the FIFO together stay below its depth.
  logic [FifoCountW-1:0] fifo_count;
  logic [FifoCountW-1:0] inflight;

  assign credit_ok = (32'(inflight) + 32'(fifo_count)) < FifoDepth;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + FifoCountW'(issue_probe) - FifoCountW'(box_done);
    end
  end

  // ==========================================================================
  // Probe FIFO
  // ==========================================================================
  logic [RecordW-1:0] fifo_in;
  logic [RecordW-1:0] fifo_out;

  assign fifo_in = {
    box_prev_valid,
    box_tx0,
    box_tx1,
    box_ty0,
    box_ty1,
    box_ptx0,
    box_ptx1,
    box_pty0,
    box_pty1,
    box_y,
    box_k
  };

  // The walk credit keeps the FIFO from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(FifoDepth),
      .WIDTH(RecordW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (box_done && !box_empty),
      .in_ready (),
      .in_data  (fifo_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign {
    out_prev_valid,
    out_tx0,
    out_tx1,
    out_ty0,
    out_ty1,
    out_ptx0,
    out_ptx1,
    out_pty0,
    out_pty1,
    out_y,
    out_k
  } = fifo_out;

endmodule
