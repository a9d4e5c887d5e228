// ============================================================================
// pa_tile_dir_prop_chk.sv : directory victim eligibility property
// ============================================================================

module pa_tile_dir_prop_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         alloc,
    input seq_t                                         retired,
    input slot_state_e                                  victim_state,
    input logic                                         victim_held,
    input logic                                         victim_pin_valid,
    input seq_t                                         victim_pin,
    input logic                                         read_valid,
    input set_t                                         read_set,
    input set_t                                         read_req_set,
    input dir_slot_t   [CACHE_WAYS-1:0]                 read_ways,
    input slot_state_e                                  slot_state      [CACHE_SETS][CACHE_WAYS],
    input logic                                         slot_held       [CACHE_SETS][CACHE_WAYS],
    input logic                                         slot_pin_valid  [CACHE_SETS][CACHE_WAYS],
    input seq_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] slot_pin
);

  // ==========================================================================
  // Victim
  // ==========================================================================
  // The victim is judged on the slot arrays as they stand in the clock of
  // the allocation, not on the copy that the read stage chose it from.
  logic victim_free;

  assign victim_free = victim_state != SLOT_PENDING && !victim_held &&
      !(victim_pin_valid && victim_pin >= retired);

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // These close the induction of the formal proof. The set copy of the
  // read stage matches the arrays in every field that eligibility reads,
  // and an invalid slot is neither held nor pinned.
  logic copy_exact;
  logic invalid_clean;
  logic read_set_exact;

  always_comb begin
    copy_exact = 1'b1;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (read_ways[w].state != slot_state[read_set][w]
          || read_ways[w].held != slot_held[read_set][w]
          || read_ways[w].pin_valid != slot_pin_valid[read_set][w]
          || (read_ways[w].pin_valid && read_ways[w].pin != slot_pin[read_set][w])) begin
        copy_exact = 1'b0;
      end
    end
  end

  always_comb begin
    invalid_clean = 1'b1;
    for (int s = 0; s < CACHE_SETS; s++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (slot_state[s][w] == SLOT_INVALID && (slot_held[s][w] || slot_pin_valid[s][w])) begin
          invalid_clean = 1'b0;
        end
      end
    end
  end

  assign read_set_exact = !read_valid || read_set == read_req_set;

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      if (alloc) begin
        a_victim_free : assert (victim_free);
      end
      a_copy_exact : assert (copy_exact);
      a_invalid_clean : assert (invalid_clean);
      a_read_set_exact : assert (read_set_exact);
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

  a_copy_exact :
  assert property (@(posedge clk) disable iff (!rst_n) copy_exact)
  else $error("pa_tile_dir: read-stage copy of set %0d differs from the slots", read_set);

  a_invalid_clean :
  assert property (@(posedge clk) disable iff (!rst_n) invalid_clean)
  else $error("pa_tile_dir: invalid slot held or pinned");

  a_read_set_exact :
  assert property (@(posedge clk) disable iff (!rst_n) read_set_exact)
  else
    $error(
        "pa_tile_dir: read stage holds set %0d for a request of set %0d", read_set, read_req_set
    );
`endif

endmodule
