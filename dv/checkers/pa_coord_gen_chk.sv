// ============================================================================
// pa_coord_gen_chk.sv : coordinate generator handshake and credit checks
// ============================================================================

module pa_coord_gen_chk
  import pa_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 48
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         abort,
    input logic                         quad_valid,
    input logic                         quad_ready,
    input quad_coord_t                  quad_data,
    input logic        [           6:0] inflight,
    input logic        [           5:0] out_count,
    input logic                         push,
    input logic                         step_pop,
    input logic                         step_valid,
    input logic                         start_pop,
    input logic                         start_valid,
    input logic                         rd_en,
    input logic        [MESH_IDX_W-1:0] rd_row,
    input logic        [MESH_IDX_W-1:0] rows_ready,
    input logic                         done
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Output handshake
  // ==========================================================================
  a_hold_valid :
  assert property (quad_valid && !quad_ready && !abort |=> quad_valid || abort || flush)
  else $error("quad_out valid dropped without a transfer");

  a_hold_data :
  assert property (quad_valid && !quad_ready && !abort |=> $stable(quad_data) || abort || flush)
  else $error("quad_out data changed while stalled");

  a_silent_abort :
  assert property (abort |-> !quad_valid)
  else $error("quad_out valid during abort");

  // ==========================================================================
  // Output credit
  // ==========================================================================
  a_credit :
  assert property (32'(out_count) + 32'(inflight) <= OUT_DEPTH)
  else $error("more quads in flight than output FIFO space");

  a_push_room :
  assert property (push |-> 32'(out_count) < OUT_DEPTH)
  else $error("push into a full output FIFO");

  // ==========================================================================
  // Mesh records and reads
  // ==========================================================================
  a_step_record :
  assert property (step_pop |-> step_valid)
  else $error("mesh step record used before it was produced");

  a_start_record :
  assert property (start_pop |-> start_valid)
  else $error("mesh start record used before it was produced");

  a_row_resident :
  assert property (rd_en |-> rd_row < rows_ready)
  else $error("mesh row read before it is resident");

  a_done_sticky :
  assert property (done && !flush |=> done)
  else $error("coord_done fell without a flush");

endmodule
