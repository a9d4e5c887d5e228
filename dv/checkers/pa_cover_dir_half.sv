// ============================================================================
// pa_cover_dir_half.sv : cover points of one directory half
// ============================================================================

module pa_cover_dir_half (
    input logic clk,
    input logic rst_n,
    input logic is_demand,
    input logic do_hit,
    input logic hit_pending,
    input logic merge,
    input logic replay,
    input logic hold
);

  // ==========================================================================
  // Merges, replays and holds
  // ==========================================================================
  c_merge_pending_fill :
  cover property (@(posedge clk) disable iff (!rst_n) is_demand && do_hit && hit_pending);

  c_merge_allocation :
  cover property (@(posedge clk) disable iff (!rst_n) do_hit && merge);

  c_dir_replay :
  cover property (@(posedge clk) disable iff (!rst_n) replay);

  c_dir_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold);

endmodule
