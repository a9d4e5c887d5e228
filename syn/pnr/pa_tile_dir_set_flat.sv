// ============================================================================
// pa_tile_dir_set_flat.sv : flat-port wrapper of the set select of one
// directory half
// ============================================================================

module pa_tile_dir_set_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                  clk_core,
    input  logic                  rst_core_n,
    input  logic                  flush,
    input  logic                  select_valid,
    input  set_t                  select_set,
    output set_t                  read_set,
    output way_t                  read_newest,
    input  logic                  done_valid,
    input  set_t                  done_set,
    input  logic                  writeback_valid,
    input  set_t                  writeback_set,
    input  set_t                  write_set,
    input  logic                  hit_valid,
    input  logic                  alloc_valid,
    input  way_t                  alloc_way,
    output logic                  copy_done,
    output logic                  copy_writeback,
    output logic                  copy_hit,
    output logic                  copy_alloc
);

  // The newest allocation of each set is read by the checkers only.
  way_t [CACHE_SETS-1:0] st_newest;

  // ==========================================================================
  // Set select
  // ==========================================================================
  pa_tile_dir_set u_set (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .flush          (flush),
      .select_valid   (select_valid),
      .select_set     (select_set),
      .read_set       (read_set),
      .read_newest    (read_newest),
      .done_valid     (done_valid),
      .done_set       (done_set),
      .writeback_valid(writeback_valid),
      .writeback_set  (writeback_set),
      .write_set      (write_set),
      .hit_valid      (hit_valid),
      .alloc_valid    (alloc_valid),
      .alloc_way      (alloc_way),
      .copy_done      (copy_done),
      .copy_writeback (copy_writeback),
      .copy_hit       (copy_hit),
      .copy_alloc     (copy_alloc),
      .st_newest      (st_newest)
  );

endmodule
