// ============================================================================
// pa_compositor_chk.sv : compositor handshake, layer join and abort checks
// ============================================================================

module pa_compositor_chk
  import pa_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       abort,
    input logic                       aborted,
    input logic                       accept,
    input logic      [NUM_LAYERS-1:0] covered,
    input logic      [NUM_LAYERS-1:0] layer_valid,
    input logic      [NUM_LAYERS-1:0] layer_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input out_quad_t                  out_data,
    input logic      [           4:0] skid_count,
    input logic      [           3:0] inflight,
    input logic                       push
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Output handshake
  // ==========================================================================
  a_hold_valid :
  assert property (out_valid && !out_ready && !abort |=> out_valid || abort || flush)
  else $error("out valid dropped without a transfer");

  a_hold_data :
  assert property (out_valid && !out_ready && !abort |=> $stable(out_data) || abort || flush)
  else $error("out data changed while stalled");

  a_silent_abort :
  assert property ((abort || aborted) |-> !out_valid)
  else $error("out valid between abort and flush");

  a_no_push_aborted :
  assert property (aborted |-> !push)
  else $error("skid FIFO written after an abort");

  // ==========================================================================
  // Layer join and credit
  // ==========================================================================
  a_layer_join :
  assert property (accept |-> (covered & ~layer_valid) == '0)
  else $error("quad accepted without its layer quads");

  a_layer_only_inside :
  assert property (!aborted |-> (layer_ready & ~covered) == '0)
  else $error("layer quad taken for a quad not covered by the layer");

  a_credit :
  assert property (32'(skid_count) + 32'(inflight) <= SKID_DEPTH)
  else $error("more quads in flight than skid FIFO space");

endmodule
