// ============================================================================
// pa_tile_dir_slots.sv : slot arrays and set copy of one directory half
// ============================================================================

// The slots of a half are laid out as one module per way and the set select
// with the newest allocation of each set. This body only connects them and
// gathers the slot arrays for the checkers.
//
// The set of the next request is selected from the arrays and registered,
// together with the updates written in the same clock, so that the copy
// always equals the arrays. The 64-to-1 select and the victim choice then
// sit in separate clocks.
module pa_tile_dir_slots
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       select_valid,
    input  set_t                       select_set,
    output set_t                       read_set,
    output dir_slot_t [CACHE_WAYS-1:0] read_ways,
    output way_t                       read_newest,
    input  logic                       done_valid,
    input  set_t                       done_set,
    input  way_t                       done_way,
    input  logic                       done_error,
    input  logic                       writeback_valid,
    input  set_t                       writeback_set,
    input  way_t                       writeback_way,
    input  seq_t                       writeback_seq,
    input  stamp_t                     writeback_stamp,
    input  set_t                       write_set,
    input  tag_t                       write_tag,
    input  seq_t                       write_seq,
    input  stamp_t                     write_stamp,
    input  logic                       write_demand,
    input  logic                       write_prefetch,
    input  logic                       hit_valid,
    input  way_t                       hit_way,
    input  logic                       alloc_valid,
    input  way_t                       alloc_way,
    input  ticket_t                    alloc_ticket
);

  typedef logic [CACHE_WAYS-1:0] way_mask_t;

  // ==========================================================================
  // Slot arrays, gathered from the ways
  // ==========================================================================
  // They are read by the checkers and the formal harness only.
  // verilator lint_off UNUSEDSIGNAL
  slot_state_e                                  st_state        [CACHE_SETS] [CACHE_WAYS];
  logic                                         st_pin_valid    [CACHE_SETS] [CACHE_WAYS];
  logic                                         st_held         [CACHE_SETS] [CACHE_WAYS];
  logic                                         st_pref         [CACHE_SETS] [CACHE_WAYS];
  way_t                                         st_newest       [CACHE_SETS];
  tag_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_tag;
  ticket_t     [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_ticket;
  seq_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_pin;
  stamp_t      [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_stamp;
  way_mask_t   [CACHE_SETS-1:0]                 st_pf_fill;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Set select and newest allocation
  // ==========================================================================
  logic                  copy_done;
  logic                  copy_writeback;
  logic                  copy_hit;
  logic                  copy_alloc;
  way_t [CACHE_SETS-1:0] set_newest;

  pa_tile_dir_set u_set (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .st_newest      (set_newest)
  );

  for (genvar s = 0; s < CACHE_SETS; s++) begin : g_newest
    assign st_newest[s] = set_newest[s];
  end

  // ==========================================================================
  // Ways
  // ==========================================================================
  for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_way
    slot_state_e [CACHE_SETS-1:0] way_state;
    logic        [CACHE_SETS-1:0] way_pin_valid;
    logic        [CACHE_SETS-1:0] way_held;
    logic        [CACHE_SETS-1:0] way_pref;
    tag_t        [CACHE_SETS-1:0] way_tag;
    ticket_t     [CACHE_SETS-1:0] way_ticket;
    seq_t        [CACHE_SETS-1:0] way_pin;
    stamp_t      [CACHE_SETS-1:0] way_stamp;
    logic        [CACHE_SETS-1:0] way_pf_fill;

    pa_tile_dir_way u_way (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .way            (way_t'(w)),
        .select_valid   (select_valid),
        .select_set     (select_set),
        .read_way       (read_ways[w]),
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
        .st_state       (way_state),
        .st_pin_valid   (way_pin_valid),
        .st_held        (way_held),
        .st_pref        (way_pref),
        .st_tag         (way_tag),
        .st_ticket      (way_ticket),
        .st_pin         (way_pin),
        .st_stamp       (way_stamp),
        .st_pf_fill     (way_pf_fill)
    );

    for (genvar s = 0; s < CACHE_SETS; s++) begin : g_set
      assign st_state[s][w]     = way_state[s];
      assign st_pin_valid[s][w] = way_pin_valid[s];
      assign st_held[s][w]      = way_held[s];
      assign st_pref[s][w]      = way_pref[s];
      assign st_tag[s][w]       = way_tag[s];
      assign st_ticket[s][w]    = way_ticket[s];
      assign st_pin[s][w]       = way_pin[s];
      assign st_stamp[s][w]     = way_stamp[s];
      assign st_pf_fill[s][w]   = way_pf_fill[s];
    end
  end

endmodule
