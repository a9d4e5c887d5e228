// ============================================================================
// pa_scan_fifo_flat.sv : flat-port wrapper of the scan-ahead probe FIFO
// ============================================================================

module pa_scan_fifo_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Control and credit
    // ========================================================================
    input  logic clear,
    input  logic issue_probe,
    output logic credit_ok,

    // ========================================================================
    // Probe boxes in
    // ========================================================================
    input logic                box_done,
    input logic                box_empty,
    input logic                box_prev_valid,
    input logic [TILE_X_W-1:0] box_tx0,
    input logic [TILE_X_W-1:0] box_tx1,
    input logic [TILE_Y_W-1:0] box_ty0,
    input logic [TILE_Y_W-1:0] box_ty1,
    input logic [TILE_X_W-1:0] box_ptx0,
    input logic [TILE_X_W-1:0] box_ptx1,
    input logic [TILE_Y_W-1:0] box_pty0,
    input logic [TILE_Y_W-1:0] box_pty1,
    input logic [ OUT_Y_W-1:0] box_y,
    input logic [ PROBE_W-1:0] box_k,

    // ========================================================================
    // Probe boxes out
    // ========================================================================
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

  // ==========================================================================
  // Probe FIFO
  // ==========================================================================
  pa_scan_fifo u_probe_fifo (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .clear         (clear),
      .issue_probe   (issue_probe),
      .credit_ok     (credit_ok),
      .box_done      (box_done),
      .box_empty     (box_empty),
      .box_prev_valid(box_prev_valid),
      .box_tx0       (box_tx0),
      .box_tx1       (box_tx1),
      .box_ty0       (box_ty0),
      .box_ty1       (box_ty1),
      .box_ptx0      (box_ptx0),
      .box_ptx1      (box_ptx1),
      .box_pty0      (box_pty0),
      .box_pty1      (box_pty1),
      .box_y         (box_y),
      .box_k         (box_k),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_prev_valid(out_prev_valid),
      .out_tx0       (out_tx0),
      .out_tx1       (out_tx1),
      .out_ty0       (out_ty0),
      .out_ty1       (out_ty1),
      .out_ptx0      (out_ptx0),
      .out_ptx1      (out_ptx1),
      .out_pty0      (out_pty0),
      .out_pty1      (out_pty1),
      .out_y         (out_y),
      .out_k         (out_k)
  );

endmodule
