// ============================================================================
// pa_tile_dir_slots.sv : slot arrays and set copy of one directory half
// ============================================================================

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
  // Slot arrays
  // ==========================================================================
  // Kept in flops rather than RAM: a flush clears every slot in one clock,
  // and the write stage, a table write-back and a fill completion update
  // three different slots in the same clock. The wide fields are packed
  // arrays, so that synthesis never infers them as memories.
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

  // ==========================================================================
  // Set select
  // ==========================================================================
  // The set of the next request is selected from the arrays and registered,
  // together with the updates written in the same clock, so that the copy
  // always equals the arrays. The 64-to-1 select and the victim choice then
  // sit in separate clocks.
  dir_slot_t   [CACHE_WAYS-1:0]                 selected;
  way_t                                         selected_newest;

  always_comb begin
    selected_newest = st_newest[select_set];
    for (int w = 0; w < CACHE_WAYS; w++) begin
      selected[w] = '{
          state: st_state[select_set][w],
          tag: st_tag[select_set][w],
          ticket: st_ticket[select_set][w],
          pin: st_pin[select_set][w],
          stamp: st_stamp[select_set][w],
          pin_valid: st_pin_valid[select_set][w],
          held: st_held[select_set][w],
          pref: st_pref[select_set][w],
          pf_fill: st_pf_fill[select_set][w]
      };
    end
  end

  // ==========================================================================
  // Set copy
  // ==========================================================================
  set_t                       copy_set;
  dir_slot_t [CACHE_WAYS-1:0] copy_base;
  dir_slot_t [CACHE_WAYS-1:0] copy_next;
  way_t                       copy_newest;

  assign copy_set = select_valid ? select_set : read_set;

  // Writes of this clock
  always_comb begin
    copy_base   = select_valid ? selected : read_ways;
    copy_newest = select_valid ? selected_newest : read_newest;
    if (alloc_valid && (write_set == copy_set)) begin
      copy_newest = alloc_way;
    end
    for (int w = 0; w < CACHE_WAYS; w++) begin
      copy_next[w] = copy_base[w];
      if (done_valid && (done_set == copy_set) && (done_way == way_t'(w))) begin
        copy_next[w].state = done_error ? SLOT_ERROR : SLOT_VALID;
      end
      if (writeback_valid && (writeback_set == copy_set) && (writeback_way == way_t'(w))) begin
        copy_next[w].pin_valid = 1'b1;
        copy_next[w].held      = 1'b0;
        copy_next[w].pin       = writeback_seq;
        copy_next[w].stamp     = writeback_stamp;
      end
      if (hit_valid && (write_set == copy_set) && (hit_way == way_t'(w))) begin
        copy_next[w].stamp = write_stamp;
        if (write_demand) begin
          copy_next[w].pin_valid = 1'b1;
          copy_next[w].held      = 1'b1;
          copy_next[w].pref      = 1'b0;
          copy_next[w].pin       = write_seq;
        end
      end
      if (alloc_valid && (write_set == copy_set) && (alloc_way == way_t'(w))) begin
        copy_next[w].state     = SLOT_PENDING;
        copy_next[w].tag       = write_tag;
        copy_next[w].ticket    = alloc_ticket;
        copy_next[w].pin_valid = write_demand;
        copy_next[w].held      = write_demand;
        copy_next[w].pref      = write_prefetch;
        copy_next[w].pf_fill   = write_prefetch;
        copy_next[w].stamp     = write_stamp;
        if (write_demand) begin
          copy_next[w].pin = write_seq;
        end
      end
    end
  end

  // The copy is cleared with the arrays at a flush
  always_ff @(posedge clk) begin
    read_set    <= copy_set;
    read_ways   <= copy_next;
    read_newest <= copy_newest;
    if (!rst_n || flush) begin
      read_newest <= '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        read_ways[w].state     <= SLOT_INVALID;
        read_ways[w].pin_valid <= 1'b0;
        read_ways[w].held      <= 1'b0;
        read_ways[w].pref      <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================
  // Later writes in each block take priority: an allocation over a hit,
  // a hit over a table write-back, and an allocation over a completion.
  // A completion and an allocation never meet on one slot.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        st_newest[s] <= '0;
        for (int w = 0; w < CACHE_WAYS; w++) begin
          st_state[s][w]     <= SLOT_INVALID;
          st_pin_valid[s][w] <= 1'b0;
          st_held[s][w]      <= 1'b0;
          st_pref[s][w]      <= 1'b0;
        end
      end
    end else begin
      if (done_valid) begin
        st_state[done_set][done_way] <= done_error ? SLOT_ERROR : SLOT_VALID;
      end

      if (writeback_valid) begin
        st_pin_valid[writeback_set][writeback_way] <= 1'b1;
        st_held[writeback_set][writeback_way]      <= 1'b0;
      end

      if (hit_valid && write_demand) begin
        st_pin_valid[write_set][hit_way] <= 1'b1;
        st_held[write_set][hit_way]      <= 1'b1;
        st_pref[write_set][hit_way]      <= 1'b0;
      end

      if (alloc_valid) begin
        st_newest[write_set]               <= alloc_way;
        st_state[write_set][alloc_way]     <= SLOT_PENDING;
        st_pin_valid[write_set][alloc_way] <= write_demand;
        st_held[write_set][alloc_way]      <= write_demand;
        st_pref[write_set][alloc_way]      <= write_prefetch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_valid) begin
      st_pin[writeback_set][writeback_way]   <= writeback_seq;
      st_stamp[writeback_set][writeback_way] <= writeback_stamp;
    end

    if (hit_valid) begin
      st_stamp[write_set][hit_way] <= write_stamp;
      if (write_demand) begin
        st_pin[write_set][hit_way] <= write_seq;
      end
    end

    if (alloc_valid) begin
      st_tag[write_set][alloc_way]     <= write_tag;
      st_ticket[write_set][alloc_way]  <= alloc_ticket;
      st_pf_fill[write_set][alloc_way] <= write_prefetch;
      st_stamp[write_set][alloc_way]   <= write_stamp;
      if (write_demand) begin
        st_pin[write_set][alloc_way] <= write_seq;
      end
    end
  end

endmodule
