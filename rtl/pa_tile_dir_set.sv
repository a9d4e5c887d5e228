// ============================================================================
// pa_tile_dir_set.sv : set select and newest allocation of one directory half
// ============================================================================

// Registers the set of the read stage and its newest allocation, and tells
// the ways which of the writes of this clock fall in the set that the copy
// takes, so that the copy always equals the arrays.
module pa_tile_dir_set
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic flush,
    input  logic select_valid,
    input  set_t select_set,
    output set_t read_set,
    output way_t read_newest,
    input  logic done_valid,
    input  set_t done_set,
    input  logic writeback_valid,
    input  set_t writeback_set,
    input  set_t write_set,
    input  logic hit_valid,
    input  logic alloc_valid,
    input  way_t alloc_way,
    output logic copy_done,
    output logic copy_writeback,
    output logic copy_hit,
    output logic copy_alloc,
    output way_t [CACHE_SETS-1:0] st_newest
);

  // ==========================================================================
  // Newest allocation of each set
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        st_newest[s] <= '0;
      end
    end else if (alloc_valid) begin
      st_newest[write_set] <= alloc_way;
    end
  end

  // ==========================================================================
  // Set copy
  // ==========================================================================
  set_t copy_set;
  way_t selected_newest;
  way_t copy_newest;

  assign copy_set        = select_valid ? select_set : read_set;
  assign selected_newest = st_newest[select_set];

  // Writes of this clock
  assign copy_done      = done_valid && (done_set == copy_set);
  assign copy_writeback = writeback_valid && (writeback_set == copy_set);
  assign copy_hit       = hit_valid && (write_set == copy_set);
  assign copy_alloc     = alloc_valid && (write_set == copy_set);

  always_comb begin
    copy_newest = select_valid ? selected_newest : read_newest;
    if (copy_alloc) begin
      copy_newest = alloc_way;
    end
  end

  // The copy is cleared with the arrays at a flush
  always_ff @(posedge clk) begin
    read_set    <= copy_set;
    read_newest <= copy_newest;
    if (!rst_n || flush) begin
      read_newest <= '0;
    end
  end

endmodule
