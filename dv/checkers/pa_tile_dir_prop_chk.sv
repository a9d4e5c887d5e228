// ============================================================================
// pa_tile_dir_prop_chk.sv : directory victim eligibility property
// ============================================================================

module pa_tile_dir_prop_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        alloc,
    input seq_t        retired,
    input slot_state_e victim_state,
    input logic        victim_held,
    input logic        victim_pin_valid,
    input seq_t        victim_pin
);

  // The victim is judged on the slot arrays as they stand in the clock of
  // the allocation, not on the copy that the read stage chose it from.
  logic victim_free;

  assign victim_free = victim_state != SLOT_PENDING && !victim_held &&
      !(victim_pin_valid && victim_pin >= retired);

`ifdef FORMAL
  always_comb begin
    if (rst_n && alloc) begin
      a_victim_free : assert (victim_free);
    end
  end
`else
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> victim_free)
  else
    $error(
        "pa_tile_dir: victim in state %0d, held %0b, pin %0h of %0h",
        victim_state,
        victim_held,
        victim_pin,
        retired
    );
`endif

endmodule
