// ============================================================================
// pa_cover_dir_half.sv : cover points of one directory half
// ============================================================================

module pa_cover_dir_half
  import pa_cache_pkg::*;
(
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

  // ==========================================================================
  // Table write-back in the select clock
  // ==========================================================================
  // The stage signals are reached by name in the half that this module is
  // bound into, because the bind connects only the decision signals.
  logic select_load;
  logic select_writeback_now;
  way_t select_writeback_way_now;
  logic read_valid;
  logic read_found;
  way_t read_way;
  logic write_valid;
  logic write_prefetch;

  assign select_load = pa_tile_dir_half.s_load;
  assign select_writeback_now = pa_tile_dir_half.pin_here
      && (pa_tile_dir_half.pin_set == pa_tile_dir_half.s_set);
  assign select_writeback_way_now = pa_tile_dir_half.pin_way;
  assign read_valid = pa_tile_dir_half.r_valid && !hold;
  assign read_found = (pa_tile_dir_half.r_hit_vec != '0) || pa_tile_dir_half.r_victim_found;
  assign read_way = (pa_tile_dir_half.r_hit_vec != '0) ? pa_tile_dir_half.r_hit_way
      : pa_tile_dir_half.r_victim;
  assign write_valid = pa_tile_dir_half.w_valid;
  assign write_prefetch = pa_tile_dir_half.is_prefetch;

  // The way that the read stage settles on (hit or victim) tells whether the
  // write-back changed that way or another way of the set
  logic select_writeback;
  way_t select_writeback_way;
  logic write_writeback;
  logic write_same_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_writeback     <= 1'b0;
      select_writeback_way <= '0;
      write_writeback      <= 1'b0;
      write_same_way       <= 1'b0;
    end else begin
      if (select_load) begin
        select_writeback     <= select_writeback_now;
        select_writeback_way <= select_writeback_way_now;
      end
      if (read_valid) begin
        write_writeback <= select_writeback;
        write_same_way  <= read_found && (read_way == select_writeback_way);
      end
    end
  end

  c_forward_pf_same :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_prefetch && write_writeback && write_same_way);

  c_forward_pf_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_prefetch && write_writeback && !write_same_way);

  c_forward_demand_same :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && is_demand && write_writeback && write_same_way);

  c_forward_demand_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && is_demand && write_writeback && !write_same_way);

endmodule
