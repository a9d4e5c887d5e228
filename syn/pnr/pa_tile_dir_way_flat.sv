// ============================================================================
// pa_tile_dir_way_flat.sv : flat-port wrapper of one way of a directory half
// ============================================================================

// The eight ways of a half are one module with the way as a port, so one of
// them stands for all.
module pa_tile_dir_way_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic flush,
    input way_t way,

    // ========================================================================
    // Set select and copy
    // ========================================================================
    input  logic      select_valid,
    input  set_t      select_set,
    output dir_slot_t read_way,

    // ========================================================================
    // Writes of this clock
    // ========================================================================
    input logic    done_valid,
    input set_t    done_set,
    input way_t    done_way,
    input logic    done_error,
    input logic    writeback_valid,
    input set_t    writeback_set,
    input way_t    writeback_way,
    input seq_t    writeback_seq,
    input stamp_t  writeback_stamp,
    input set_t    write_set,
    input tag_t    write_tag,
    input seq_t    write_seq,
    input stamp_t  write_stamp,
    input logic    write_demand,
    input logic    write_prefetch,
    input logic    hit_valid,
    input way_t    hit_way,
    input logic    alloc_valid,
    input way_t    alloc_way,
    input ticket_t alloc_ticket,
    input logic    copy_done,
    input logic    copy_writeback,
    input logic    copy_hit,
    input logic    copy_alloc
);

  // The slot arrays are read by the checkers only.
  slot_state_e [CACHE_SETS-1:0] st_state;
  logic        [CACHE_SETS-1:0] st_pin_valid;
  logic        [CACHE_SETS-1:0] st_held;
  logic        [CACHE_SETS-1:0] st_pref;
  tag_t        [CACHE_SETS-1:0] st_tag;
  ticket_t     [CACHE_SETS-1:0] st_ticket;
  seq_t        [CACHE_SETS-1:0] st_pin;
  stamp_t      [CACHE_SETS-1:0] st_stamp;
  logic        [CACHE_SETS-1:0] st_pf_fill;

  // ==========================================================================
  // Way
  // ==========================================================================
  pa_tile_dir_way u_way (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .flush          (flush),
      .way            (way),
      .select_valid   (select_valid),
      .select_set     (select_set),
      .read_way       (read_way),
      .done_valid     (done_valid),
      .done_set       (done_set),
      .done_way       (done_way),
      .done_error     (done_error),
      .writeback_valid(writeback_valid),
      .writeback_set  (writeback_set),
      .writeback_way  (writeback_way),
      .writeback_seq  (writeback_seq),
      .writeback_stamp(writeback_stamp),
      .write_set      (write_set),
      .write_tag      (write_tag),
      .write_seq      (write_seq),
      .write_stamp    (write_stamp),
      .write_demand   (write_demand),
      .write_prefetch (write_prefetch),
      .hit_valid      (hit_valid),
      .hit_way        (hit_way),
      .alloc_valid    (alloc_valid),
      .alloc_way      (alloc_way),
      .alloc_ticket   (alloc_ticket),
      .copy_done      (copy_done),
      .copy_writeback (copy_writeback),
      .copy_hit       (copy_hit),
      .copy_alloc     (copy_alloc),
      .st_state       (st_state),
      .st_pin_valid   (st_pin_valid),
      .st_held        (st_held),
      .st_pref        (st_pref),
      .st_tag         (st_tag),
      .st_ticket      (st_ticket),
      .st_pin         (st_pin),
      .st_stamp       (st_stamp),
      .st_pf_fill     (st_pf_fill)
  );

endmodule
