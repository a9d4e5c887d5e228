// ============================================================================
// pa_tile_dir_way.sv : slots of one way of a directory half and their copy
// ============================================================================

// Holds one way of every set. The way is a port rather than a parameter, so
// that the ways of a half are one module. Later writes in each block take
// priority: an allocation over a hit, a hit over a table write-back, and an
// allocation over a completion. A completion and an allocation never meet
// on one slot.
module pa_tile_dir_way
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  way_t        way,

    // ========================================================================
    // Set select and copy
    // ========================================================================
    input  logic        select_valid,
    input  set_t        select_set,
    output dir_slot_t   read_way,

    // ========================================================================
    // Writes of this clock, and whether each falls in the set of the copy
    // ========================================================================
    input  logic        done_valid,
    input  set_t        done_set,
    input  way_t        done_way,
    input  logic        done_error,
    input  logic        writeback_valid,
    input  set_t        writeback_set,
    input  way_t        writeback_way,
    input  seq_t        writeback_seq,
    input  stamp_t      writeback_stamp,
    input  set_t        write_set,
    input  tag_t        write_tag,
    input  seq_t        write_seq,
    input  stamp_t      write_stamp,
    input  logic        write_demand,
    input  logic        write_prefetch,
    input  logic        hit_valid,
    input  way_t        hit_way,
    input  logic        alloc_valid,
    input  way_t        alloc_way,
    input  ticket_t     alloc_ticket,
    input  logic        copy_done,
    input  logic        copy_writeback,
    input  logic        copy_hit,
    input  logic        copy_alloc,

    // ========================================================================
    // Slot arrays of this way, for the checkers
    // ========================================================================
    output slot_state_e [CACHE_SETS-1:0] st_state,
    output logic        [CACHE_SETS-1:0] st_pin_valid,
    output logic        [CACHE_SETS-1:0] st_held,
    output logic        [CACHE_SETS-1:0] st_pref,
    output tag_t        [CACHE_SETS-1:0] st_tag,
    output ticket_t     [CACHE_SETS-1:0] st_ticket,
    output seq_t        [CACHE_SETS-1:0] st_pin,
    output stamp_t      [CACHE_SETS-1:0] st_stamp,
    output logic        [CACHE_SETS-1:0] st_pf_fill
);

  // Kept in flops rather than RAM: a flush clears every slot in one clock,
  // and the write stage, a table write-back and a fill completion update
  // three different slots in the same clock.
  logic done_here;
  logic writeback_here;
  logic hit_here;
  logic alloc_here;

  assign done_here      = done_valid && (done_way == way);
  assign writeback_here = writeback_valid && (writeback_way == way);
  assign hit_here       = hit_valid && (hit_way == way);
  assign alloc_here     = alloc_valid && (alloc_way == way);

  // ==========================================================================
  // Set select
  // ==========================================================================
  dir_slot_t selected;

  assign selected = '{
          state: st_state[select_set],
          tag: st_tag[select_set],
          ticket: st_ticket[select_set],
          pin: st_pin[select_set],
          stamp: st_stamp[select_set],
          pin_valid: st_pin_valid[select_set],
          held: st_held[select_set],
          pref: st_pref[select_set],
          pf_fill: st_pf_fill[select_set]
      };

  // ==========================================================================
  // Copy
  // ==========================================================================
  dir_slot_t copy_next;

  always_comb begin
    copy_next = select_valid ? selected : read_way;
    if (copy_done && (done_way == way)) begin
      copy_next.state = done_error ? SLOT_ERROR : SLOT_VALID;
    end
    if (copy_writeback && (writeback_way == way)) begin
      copy_next.pin_valid = 1'b1;
      copy_next.held      = 1'b0;
      copy_next.pin       = writeback_seq;
      copy_next.stamp     = writeback_stamp;
    end
    if (copy_hit && (hit_way == way)) begin
      copy_next.stamp = write_stamp;
      if (write_demand) begin
        copy_next.pin_valid = 1'b1;
        copy_next.held      = 1'b1;
        copy_next.pref      = 1'b0;
        copy_next.pin       = write_seq;
      end
    end
    if (copy_alloc && (alloc_way == way)) begin
      copy_next.state     = SLOT_PENDING;
      copy_next.tag       = write_tag;
      copy_next.ticket    = alloc_ticket;
      copy_next.pin_valid = write_demand;
      copy_next.held      = write_demand;
      copy_next.pref      = write_prefetch;
      copy_next.pf_fill   = write_prefetch;
      copy_next.stamp     = write_stamp;
      if (write_demand) begin
        copy_next.pin = write_seq;
      end
    end
  end

  // The copy is cleared with the arrays at a flush
  always_ff @(posedge clk) begin
    read_way <= copy_next;
    if (!rst_n || flush) begin
      read_way.state     <= SLOT_INVALID;
      read_way.pin_valid <= 1'b0;
      read_way.held      <= 1'b0;
      read_way.pref      <= 1'b0;
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        st_state[s]     <= SLOT_INVALID;
        st_pin_valid[s] <= 1'b0;
        st_held[s]      <= 1'b0;
        st_pref[s]      <= 1'b0;
      end
    end else begin
      if (done_here) begin
        st_state[done_set] <= done_error ? SLOT_ERROR : SLOT_VALID;
      end

      if (writeback_here) begin
        st_pin_valid[writeback_set] <= 1'b1;
        st_held[writeback_set]      <= 1'b0;
      end

      if (hit_here && write_demand) begin
        st_pin_valid[write_set] <= 1'b1;
        st_held[write_set]      <= 1'b1;
        st_pref[write_set]      <= 1'b0;
      end

      if (alloc_here) begin
        st_state[write_set]     <= SLOT_PENDING;
        st_pin_valid[write_set] <= write_demand;
        st_held[write_set]      <= write_demand;
        st_pref[write_set]      <= write_prefetch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_here) begin
      st_pin[writeback_set]   <= writeback_seq;
      st_stamp[writeback_set] <= writeback_stamp;
    end

    if (hit_here) begin
      st_stamp[write_set] <= write_stamp;
      if (write_demand) begin
        st_pin[write_set] <= write_seq;
      end
    end

    if (alloc_here) begin
      st_tag[write_set]     <= write_tag;
      st_ticket[write_set]  <= alloc_ticket;
      st_pf_fill[write_set] <= write_prefetch;
      st_stamp[write_set]   <= write_stamp;
      if (write_demand) begin
        st_pin[write_set] <= write_seq;
      end
    end
  end

endmodule
